/* Reference model entry points for the testbench */

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "chx_model.h"

#define ERROR_KEEP 256
#define ERROR_LENGTH 400
#define STAT_COUNT 64

config_t cfg;

static uint64_t random_state = 1;
static uint64_t value_seed;

static char errors[ERROR_KEEP][ERROR_LENGTH];
static int error_head;
static int error_tail;
static int error_total;
static char error_out[ERROR_LENGTH];

typedef struct stat_entry {
  char name[32];
  int64_t count;
  int64_t sum;
  int64_t max;
} stat_entry_t;

static stat_entry_t stats[STAT_COUNT];
static int stat_used;
static char stat_out[128];

/* Randomness */
uint32_t rnd(void) {
  random_state ^= random_state >> 12;
  random_state ^= random_state << 25;
  random_state ^= random_state >> 27;
  return (uint32_t)((random_state * 0x2545f4914f6cdd1dull) >> 32);
}

uint32_t rnd_range(uint32_t low, uint32_t high) {
  if (high <= low) return low;
  return low + rnd() % (high - low + 1);
}

int rnd_permille(int permille) {
  return permille > 0 && (int)(rnd() % 1000) < permille;
}

static uint64_t splitmix(uint64_t value) {
  value += 0x9e3779b97f4a7c15ull;
  value = (value ^ (value >> 30)) * 0xbf58476d1ce4e5b9ull;
  value = (value ^ (value >> 27)) * 0x94d049bb133111ebull;
  return value ^ (value >> 31);
}

void initial_line_value(uint64_t addr, uint8_t *data) {
  int i;

  for (i = 0; i < LINE_BYTES; i += 8) {
    uint64_t word = splitmix(value_seed ^ (addr << 3) ^ (uint64_t)i);
    memcpy(&data[i], &word, 8);
  }
}

/* Errors and statistics */
void model_error(const char *fmt, ...) {
  va_list args;

  error_total++;
  if ((error_tail + 1) % ERROR_KEEP == error_head) return;
  va_start(args, fmt);
  vsnprintf(errors[error_tail], ERROR_LENGTH, fmt, args);
  va_end(args);
  if (cfg.trace != 0) printf("model error: %s\n", errors[error_tail]);
  error_tail = (error_tail + 1) % ERROR_KEEP;
}

/* Message trace, all lines or one line address */
void model_trace(uint64_t now, const line_t *line, const char *fmt, ...) {
  va_list args;

  if (cfg.trace == 0) return;
  if (cfg.trace != 1 && line != NULL && (uint64_t)cfg.trace != line->addr) return;
  printf("model %llu %010llx: ", (unsigned long long)now,
         line ? (unsigned long long)line->addr : 0ull);
  va_start(args, fmt);
  vprintf(fmt, args);
  va_end(args);
  printf("\n");
}

static stat_entry_t *stat_find(const char *name) {
  int i;

  for (i = 0; i < stat_used; i++)
    if (strcmp(stats[i].name, name) == 0) return &stats[i];
  if (stat_used == STAT_COUNT) return NULL;
  memset(&stats[stat_used], 0, sizeof(stat_entry_t));
  snprintf(stats[stat_used].name, sizeof(stats[stat_used].name), "%s", name);
  return &stats[stat_used++];
}

void stat_add(const char *name, int64_t value) {
  stat_entry_t *entry = stat_find(name);

  if (entry == NULL) return;
  entry->count++;
  entry->sum += value;
}

void stat_record_latency(const char *name, int64_t value) {
  stat_entry_t *entry = stat_find(name);

  if (entry == NULL) return;
  entry->count++;
  entry->sum += value;
  if (value > entry->max) entry->max = value;
}

static uint64_t mask_of(long long value) { return (uint64_t)value; }

static void unpack_line(const svBitVecVal *words, uint8_t *bytes) {
  int b;

  for (b = 0; b < LINE_BYTES; b++)
    bytes[b] = (uint8_t)((words[b / 4] >> (8 * (b % 4))) & 0xffu);
}

static void pack_line(const uint8_t *bytes, svBitVecVal *words) {
  int w;

  for (w = 0; w < LINE_BYTES / 4; w++)
    words[w] = (svBitVecVal)bytes[4 * w] | ((svBitVecVal)bytes[4 * w + 1] << 8) |
               ((svBitVecVal)bytes[4 * w + 2] << 16) |
               ((svBitVecVal)bytes[4 * w + 3] << 24);
}

/* Set up */
void chx_model_init(int seed) {
  host_reset(0);
  host_pool_clear();
  mem_reset_all();
  memset(&cfg, 0, sizeof(cfg));
  cfg.peers = 2;
  cfg.latency_min = 2;
  cfg.latency_max = 20;
  cfg.snoop_tags = 32;
  cfg.host_tag_bits = 8;
  cfg.snoop_bound = 2000;
  cfg.writepull_bound = 2000;
  cfg.queue_limit = 32;
  cfg.data_latency_min = -1;
  cfg.data_latency_max = -1;
  random_state = splitmix((uint64_t)(uint32_t)seed) | 1;
  value_seed = splitmix(random_state);
  error_head = error_tail = error_total = 0;
  stat_used = 0;
}

int chx_model_set(const char *name, int value) {
  static const struct {
    const char *name;
    int *field;
  } knobs[] = {
      {"peers", &cfg.peers},
      {"peer_permille", &cfg.peer_permille},
      {"snoop_permille", &cfg.snoop_permille},
      {"multi_snoop_permille", &cfg.multi_snoop_permille},
      {"snoops_max", &cfg.snoops_max},
      {"latency_min", &cfg.latency_min},
      {"latency_max", &cfg.latency_max},
      {"go_mix", &cfg.go_mix},
      {"err_permille", &cfg.err_permille},
      {"drop_permille", &cfg.drop_permille},
      {"discard_enable", &cfg.discard_enable},
      {"snoop_tags", &cfg.snoop_tags},
      {"host_tag_bits", &cfg.host_tag_bits},
      {"snoop_bound", &cfg.snoop_bound},
      {"writepull_bound", &cfg.writepull_bound},
      {"queue_limit", &cfg.queue_limit},
      {"trace", &cfg.trace},
      {"strict", &cfg.strict},
      {"rdshared_grant", &cfg.rdshared_grant},
      {"data_latency_min", &cfg.data_latency_min},
      {"data_latency_max", &cfg.data_latency_max},
  };
  size_t i;

  for (i = 0; i < sizeof(knobs) / sizeof(knobs[0]); i++)
    if (strcmp(knobs[i].name, name) == 0) {
      *knobs[i].field = value;
      if (cfg.peers > MAX_PEERS) cfg.peers = MAX_PEERS;
      if (cfg.snoop_tags > MAX_SNOOP_TAGS) cfg.snoop_tags = MAX_SNOOP_TAGS;
      return 1;
    }
  if (host_command(0, name, value)) return 1;
  model_error("unknown model setting %s", name);
  return 0;
}

void chx_model_add_line(long long addr) { host_add_line((uint64_t)addr); }

/* Time and reset */
void chx_model_tick(long long now) { host_tick((uint64_t)now); }

void chx_model_reset(long long now) { host_reset((uint64_t)now); }

/* Device to host messages */
void chx_model_d2h_req(long long now, int opcode, long long addr, int tag) {
  host_d2h_req((uint64_t)now, opcode, (uint64_t)addr, tag);
}

void chx_model_d2h_rsp(long long now, int opcode, int tag) {
  host_d2h_rsp((uint64_t)now, opcode, tag);
}

void chx_model_d2h_data(long long now, int tag, int is_snoop, int bogus,
                        long long mask, const svBitVecVal *data) {
  uint8_t bytes[LINE_BYTES];

  unpack_line(data, bytes);
  host_d2h_data((uint64_t)now, tag, is_snoop, bogus, mask_of(mask), bytes);
}

/* Host to device messages */
int chx_model_h2d_peek(long long now, int channel, int *opcode, int *state,
                       int *tag, int *host_tag, long long *addr,
                       svBitVecVal *data) {
  message_t *message;

  if (!host_peek((uint64_t)now, channel, &message)) return 0;
  *opcode = message->wire_opcode >= 0 ? message->wire_opcode : message->opcode;
  *state = message->state;
  *tag = message->tag;
  *host_tag = message->host_tag;
  *addr = (long long)message->line->addr;
  pack_line(message->data, data);
  return 1;
}

void chx_model_h2d_pop(long long now, int channel) {
  host_pop((uint64_t)now, channel);
}

/* Accelerator port */
int chx_model_axi_write_begin(long long now, long long addr, long long mask,
                              const svBitVecVal *data) {
  uint8_t bytes[LINE_BYTES];
  line_t *line = line_get((uint64_t)addr);

  unpack_line(data, bytes);
  host_axi_write_begin(line, mask_of(mask), bytes);
  return version_add(line, mask_of(mask), bytes, (uint64_t)now);
}

int chx_model_axi_write_end(long long start, long long now, long long addr,
                            int handle, int slverr) {
  line_t *line = line_get((uint64_t)addr);

  (void)start;
  host_axi_write_end(line, slverr);
  if (slverr) stat_add("axi_slverr_writes", 1);
  if (handle < 0) return 0;

  /* An SLVERR burst may still have written some of its lines, so such a write
     stays possible for ever and never hides an older value */
  if (slverr) return 0;
  version_end(line, handle, (uint64_t)now, 0);
  stat_add("axi_line_writes", 1);
  return 0;
}

int chx_model_err_grant_seen(long long start, long long now, long long addr) {
  return host_err_grant_in(line_get((uint64_t)addr), (uint64_t)start,
                           (uint64_t)now);
}

void chx_model_axi_read_begin(long long now) {
  read_window_open((uint64_t)now);
}

int chx_model_axi_read_check(long long start, long long now, long long addr,
                             long long mask, const svBitVecVal *data,
                             int slverr) {
  uint8_t bytes[LINE_BYTES];
  line_t *line = line_get((uint64_t)addr);
  int bad = 0;
  int result = 0;

  read_window_close((uint64_t)start);
  unpack_line(data, bytes);
  if (slverr) {
    stat_add("axi_slverr_reads", 1);
    if (!host_err_grant_in(line, (uint64_t)start, (uint64_t)now)) {
      model_error("read of line %010llx answered SLVERR without an error grant",
                  (unsigned long long)addr);
      result = 1;
    }
  } else if (!bytes_legal(line, mask_of(mask), bytes, (uint64_t)start,
                          (uint64_t)now, &bad)) {
    model_error("read of line %010llx (AR cycle %lld, R cycle %lld): byte %d "
                "is 0x%02x, a value the line never held in that window "
                "(memory has 0x%02x)",
                (unsigned long long)addr, start, now, bad, bytes[bad],
                line->mem[bad]);
    result = 1;
  }
  stat_add("axi_line_reads", 1);
  return result;
}

/* Directed host transactions, queued like the random ones */
void chx_model_peer_txn(long long addr, int kind, int peer) {
  host_peer_txn((uint64_t)addr, kind, peer);
}

void chx_model_snoop_txn(long long addr, int opcode) {
  host_snoop_txn((uint64_t)addr, opcode);
}

/* End of test */
void chx_model_final_begin(long long now) { host_final_begin((uint64_t)now); }

int chx_model_idle(void) { return host_idle(); }

void chx_model_final_check(long long now) { host_final_check((uint64_t)now); }

int chx_model_error_count(void) { return error_total; }

const char *chx_model_next_error(void) {
  if (error_head == error_tail) return "";
  snprintf(error_out, sizeof(error_out), "%s", errors[error_head]);
  error_head = (error_head + 1) % ERROR_KEEP;
  return error_out;
}

long long chx_model_stat(const char *name, int which) {
  int i;

  if (strncmp(name, "line_", 5) == 0 || strncmp(name, "host_", 5) == 0)
    return host_query(name, (long long)(uint32_t)which);
  for (i = 0; i < stat_used; i++)
    if (strcmp(stats[i].name, name) == 0)
      return which == 0 ? stats[i].count : which == 1 ? stats[i].sum : stats[i].max;
  return 0;
}

const char *chx_model_stat_line(int index) {
  if (index < 0 || index >= stat_used) return "";
  snprintf(stat_out, sizeof(stat_out), "%s count %lld sum %lld max %lld",
           stats[index].name, (long long)stats[index].count,
           (long long)stats[index].sum, (long long)stats[index].max);
  return stat_out;
}
