/* Host home agent with directory and peer caches */

#include <stdlib.h>
#include <string.h>

#include "chx_model.h"

typedef struct snoop_entry {
  int active;
  line_t *line;
  txn_t *txn;
  int opcode;
  int sent;
  uint64_t sent_time;
  uint64_t rsp_time;
  int late_reported;
  int rsp_done;
  int rsp_opcode;
  int data_expected;
  int data_done;
  int early_data;
  int early_bogus;
  uint64_t early_mask;
  uint64_t early_time;
  uint8_t early_bytes[LINE_BYTES];
} snoop_entry_t;

typedef struct tracker_entry {
  int active;
  line_t *line;
  txn_t *txn;
  int opcode;
  int go_pending;
  int data_pending;
  int wants_data;
  int pull_sent;
  uint64_t pull_time;
  int late_reported;
  int expect_bogus;
  int ignore_content;
  int granted;
  int outcome_err;
  int outcome_state;
  int vio_mask;
  int vio_opcode;
  int discard_vio;
} tracker_entry_t;

typedef struct vio_expect {
  int kind_mask;
  int channel;
  int opcode;
  int tag;
  int line_valid;
  uint64_t line;
} vio_expect_t;

#define VIO_KEEP 64
#define ORPHAN_LINE 0xfffff0ull
#define INJECT_MAX 8

typedef struct queue {
  message_t *items;
  int used;
  int size;
  int chosen;
} queue_t;

static queue_t queues[CH_COUNT];
static snoop_entry_t snoops[MAX_SNOOP_TAGS];
static tracker_entry_t trackers[MAX_TRACKER_TAGS];
static uint64_t message_seq;
static uint64_t scan_id;
static int host_tag_next;
static int txns_live;
static int final_mode;

static line_t **work;
static int work_used;
static int work_size;

static line_t **pool;
static int pool_used;
static int pool_size;

static uint64_t current_cycle;
static uint64_t last_evict_line;
static int evictions_seen;

static vio_expect_t vio_queue[VIO_KEEP];
static int vio_used;
static uint32_t vlog_info_value;
static uint32_t vlog_addr_lo_value;

/* Parameters of the next scenario command */
static struct {
  int go_opcode;
  int go_state;
  int snoop_first;
  int snoop_second;
  int snoop_wire;
  int snoop_conflict;
  int snoop_overtake;
  int go_after_snoop;
  int snoop_before_go;
  int data_delay;
  int orphan_tag;
  int vio_kind;
  int vio_channel;
  int vio_opcode;
  int vio_tag;
  long long vio_line;
  int snoop_gap;
  int snoop_more[INJECT_MAX];
  int snoop_more_count;
  int peer;
  int peer_ahead;
  int snoop_after_go;
} script = {0, 0, MSNP_INV, -1, -1, 0, 0, 0, 0, 1, -1, 0, 0, -1, -1, -1, -1, {0}, 0, 0, 0, -1};

/* Line work list */
static void work_add(line_t *line) {
  int i;

  for (i = 0; i < work_used; i++)
    if (work[i] == line) return;
  if (work_used == work_size) {
    work_size = work_size ? work_size * 2 : 256;
    work = (line_t **)realloc(work, (size_t)work_size * sizeof(line_t *));
  }
  work[work_used++] = line;
}

void host_add_line(uint64_t addr) {
  line_t *line = line_get(addr);

  if (line->used) return;
  line->used = 1;
  if (pool_used == pool_size) {
    pool_size = pool_size ? pool_size * 2 : 256;
    pool = (line_t **)realloc(pool, (size_t)pool_size * sizeof(line_t *));
  }
  pool[pool_used++] = line;
}

int host_pool_size(void) { return pool_used; }

void host_pool_clear(void) { pool_used = 0; }

/* Outgoing messages */
static message_t *enqueue(uint64_t now, int channel, line_t *line) {
  queue_t *queue = &queues[channel];
  message_t *message;

  if (queue->used == queue->size) {
    queue->size = queue->size ? queue->size * 2 : 64;
    queue->items = (message_t *)realloc(queue->items,
                                        (size_t)queue->size * sizeof(message_t));
  }
  message = &queue->items[queue->used++];
  memset(message, 0, sizeof(*message));
  message->channel = channel;
  message->ready =
      now + rnd_range((uint32_t)cfg.latency_min, (uint32_t)cfg.latency_max);
  message->seq = message_seq++;
  message->line = line;
  message->wire_opcode = -1;
  if (channel == CH_DATA && cfg.data_latency_min >= 0 && cfg.data_latency_max >= 0)
    message->ready = now + rnd_range((uint32_t)cfg.data_latency_min,
                                     (uint32_t)cfg.data_latency_max);
  if (channel == CH_SNOOP) message->wait_go = line->go_enqueued;
  if (channel == CH_RSP) line->go_enqueued++;
  return message;
}

static void send_go(uint64_t now, line_t *line, int opcode, int state, int tag) {
  message_t *message = enqueue(now, CH_RSP, line);

  message->opcode = opcode;
  message->state = state;
  message->tag = tag;
  trackers[tag].go_pending = 1;
}

static void send_data(uint64_t now, line_t *line, int tag) {
  message_t *message = enqueue(now, CH_DATA, line);

  message->tag = tag;
  memcpy(message->data, line->mem, LINE_BYTES);
  trackers[tag].data_pending = 1;
}

static int free_snoop_tags(void) {
  int count = 0, i;

  for (i = 0; i < cfg.snoop_tags; i++)
    if (!snoops[i].active) count++;
  return count;
}

static message_t *send_snoop(uint64_t now, line_t *line, txn_t *txn,
                             int opcode) {
  message_t *message;
  int tag;

  for (tag = 0; tag < cfg.snoop_tags; tag++)
    if (!snoops[tag].active) break;
  memset(&snoops[tag], 0, sizeof(snoops[tag]));
  snoops[tag].active = 1;
  snoops[tag].line = line;
  snoops[tag].txn = txn;
  snoops[tag].opcode = opcode;

  message = enqueue(now, CH_SNOOP, line);
  message->opcode = opcode;
  message->tag = tag;
  message->host_tag = txn->host_tag;
  line->last_snoop_tag = tag;
  txn->snoops_pending++;
  stat_add("snoops_sent", 1);
  return message;
}

/* Memory reads by peers and the final compare */
static void check_memory(uint64_t now, line_t *line, const char *what) {
  int bad = 0;

  if (!bytes_legal(line, ~0ull, line->mem, now, now, &bad))
    model_error("%s of line %010llx at cycle %llu: byte %d is 0x%02x, which "
                "no write visible at that time wrote (a completed write is "
                "missing)",
                what, (unsigned long long)line->addr, (unsigned long long)now,
                bad, line->mem[bad]);
}

static int peers_holding(line_t *line, int except) {
  int p, count = 0;

  for (p = 0; p < cfg.peers; p++)
    if (p != except && line->peer_dir[p] != DIR_I) count++;
  return count;
}

static void record_err_grant(uint64_t now, line_t *line) {
  line->err_grant_time[line->err_grant_next] = now;
  line->err_grant_next = (line->err_grant_next + 1) % MAX_ERR_GRANTS;
  stat_add("err_grants", 1);
}

int host_err_grant_in(line_t *line, uint64_t start, uint64_t end) {
  int i;

  for (i = 0; i < MAX_ERR_GRANTS; i++)
    if (line->err_grant_time[i] != 0 && line->err_grant_time[i] >= start &&
        line->err_grant_time[i] <= end)
      return 1;
  return 0;
}

static void txn_done(line_t *line, txn_t *txn) {
  if (line->active == txn) line->active = NULL;
  if (txn->blocks_line) line->raw_snoops--;
  if (txn->before_go) line->early_snoops--;
  if (txn->kind == TXN_DUT_REQ) trackers[txn->tag].txn = NULL;
  free(txn);
  txns_live--;
}

/* Device requests */
static int is_read_request(int opcode) {
  return opcode == MREQ_RDSHARED || opcode == MREQ_RDOWN ||
         opcode == MREQ_RDOWNNODATA;
}

static int is_eviction(int opcode) {
  return opcode == MREQ_DIRTYEVICT || opcode == MREQ_CLEANEVICT ||
         opcode == MREQ_CLEANEVICTNODATA;
}

/* Whether a request allows a grant, by the request table */
static int grant_allowed(int request, int opcode, int state) {
  switch (request) {
    case MREQ_RDSHARED:
      return opcode == MGO && (state == MST_I || state == MST_S ||
                               state == MST_E || state == MST_ERR);
    case MREQ_RDOWN:
      return opcode == MGO &&
             (state == MST_E || state == MST_M || state == MST_ERR);
    case MREQ_RDOWNNODATA:
      return opcode == MGO && (state == MST_E || state == MST_ERR);
    case MREQ_DIRTYEVICT:
    case MREQ_CLEANEVICT:
      return opcode == MGO_WRITEPULL || opcode == MGO_WRITEPULL_DROP;
    case MREQ_CLEANEVICTNODATA:
      return opcode == MGO && state == MST_I;
    default:
      return opcode == MGO_WRITEPULL;
  }
}

/* Log kinds a grant the request does not allow may be reported as. An
   unknown grant state is named both an unknown opcode and a disallowed
   grant by the specification, so either kind is accepted for it. */
static int grant_violation_kinds(int request, int opcode, int state) {
  if (grant_allowed(request, opcode, state)) return 0;
  if (opcode > MGO_WRITEPULL_DROP) return 1 << VIO_BAD_OPCODE;
  if (opcode == MGO && state > MST_ERR)
    return (1 << VIO_BAD_OPCODE) | (1 << VIO_BAD_GRANT);
  return 1 << VIO_BAD_GRANT;
}

static void take_forced_grant(line_t *line, int *opcode, int *state) {
  *opcode = line->force_opcode;
  *state = line->force_state;
  line->force_go = 0;
}

static void start_read(uint64_t now, line_t *line, txn_t *txn) {
  int tag = txn->tag;
  tracker_entry_t *entry = &trackers[tag];
  int opcode = MGO;
  int state;
  int with_data = 1;
  int err = rnd_permille(cfg.err_permille);
  int outcome_err;
  int p;

  /* Choose the grant */
  if (line->force_go) {
    take_forced_grant(line, &opcode, &state);
  } else if (txn->opcode == MREQ_RDSHARED && cfg.rdshared_grant > 0) {
    state = cfg.rdshared_grant - 1;
  } else if (txn->opcode == MREQ_RDSHARED) {
    int shared = peers_holding(line, -1) > 0;
    if (err) {
      state = MST_ERR;
    } else if (cfg.go_mix) {
      uint32_t pick = rnd() % (shared ? 2u : 3u);
      state = pick == 0 ? MST_S : pick == 1 ? MST_I : MST_E;
    } else {
      state = shared ? MST_S : MST_E;
    }
  } else if (err) {
    state = MST_ERR;
  } else if (txn->opcode == MREQ_RDOWN && cfg.go_mix) {
    state = (rnd() & 1) ? MST_M : MST_E;
  } else {
    state = MST_E;
  }
  entry->vio_mask = grant_violation_kinds(txn->opcode, opcode, state);
  entry->vio_opcode = opcode;
  outcome_err = entry->vio_mask != 0 || state == MST_ERR;
  entry->outcome_err = outcome_err;
  entry->outcome_state = outcome_err ? MST_ERR : state;

  /* An upgrade carries data only when a snoop removed the S copy */
  if (txn->opcode == MREQ_RDOWNNODATA) with_data = line->dut_dir == DIR_I;

  /* Directory. An upgrade that fails keeps its requester listed as a sharer,
     because the device reads its S copy until it applies the grant. */
  if (outcome_err) {
    if (!(txn->opcode == MREQ_RDOWNNODATA && line->dut_dir == DIR_S)) line->dut_dir = DIR_I;
  } else if (txn->opcode == MREQ_RDSHARED) {
    for (p = 0; p < cfg.peers; p++)
      if (line->peer_dir[p] == DIR_X) line->peer_dir[p] = DIR_S;
    line->dut_dir = state == MST_S ? DIR_S : state == MST_E ? DIR_X : DIR_I;
  } else {
    for (p = 0; p < cfg.peers; p++) line->peer_dir[p] = DIR_I;
    line->dut_dir = DIR_X;
  }

  line->forwarded_since_grant = 0;
  send_go(now, line, opcode, state, tag);
  if (with_data) send_data(now, line, tag);
  stat_add("grants", 1);
  txn_done(line, txn);
}

static void start_eviction(uint64_t now, line_t *line, txn_t *txn) {
  tracker_entry_t *entry = &trackers[txn->tag];
  int dirty = txn->opcode == MREQ_DIRTYEVICT;
  int owned = line->dut_dir == DIR_X;
  int stale = line->dut_dir == DIR_I || (dirty && line->dut_dir == DIR_S);
  int opcode;
  int state = MST_I;
  int drop;

  if (dirty && !owned && !line->forwarded_since_grant)
    model_error("DirtyEvict of line %010llx, which the device gave up without "
                "forwarding its data",
                (unsigned long long)line->addr);

  /* Choose the answer; a disallowed grant is handled as GO_WritePull */
  if (line->force_go) {
    take_forced_grant(line, &opcode, &state);
  } else {
    opcode = (!dirty || stale) && rnd_permille(cfg.drop_permille)
                 ? MGO_WRITEPULL_DROP
                 : MGO_WRITEPULL;
  }
  entry->vio_mask = grant_violation_kinds(txn->opcode, opcode, state);
  entry->vio_opcode = opcode;
  drop = entry->vio_mask == 0 && opcode == MGO_WRITEPULL_DROP;

  /* Only clean or snooped data may be dropped */
  entry->wants_data = !(drop && cfg.discard_enable && (!dirty || stale));
  entry->discard_vio = drop && dirty && !stale;
  entry->expect_bogus = stale;
  entry->ignore_content = stale;
  line->dut_dir = DIR_I;

  send_go(now, line, opcode, state, txn->tag);
  stat_add(drop ? "evictions_dropped" : "evictions_pulled", 1);
  if (entry->wants_data) {
    txn->waiting_data = 1;
  } else {
    txn_done(line, txn);
  }
}

static void start_uncached_write(uint64_t now, line_t *line, txn_t *txn) {
  tracker_entry_t *entry = &trackers[txn->tag];
  int opcode = MGO_WRITEPULL;
  int state = MST_I;
  int p;

  if (line->force_go) take_forced_grant(line, &opcode, &state);
  entry->vio_mask = grant_violation_kinds(txn->opcode, opcode, state);
  entry->vio_opcode = opcode;
  entry->outcome_err = entry->vio_mask != 0;
  line->dut_dir = DIR_I;
  send_go(now, line, opcode, state, txn->tag);

  /* A WrInv completed as Err sends no data */
  if (entry->outcome_err) {
    txn_done(line, txn);
    return;
  }
  for (p = 0; p < cfg.peers; p++) line->peer_dir[p] = DIR_I;
  entry->wants_data = 1;
  txn->waiting_data = 1;
}

static void start_dut_request(uint64_t now, line_t *line, txn_t *txn) {
  switch (txn->opcode) {
    case MREQ_RDSHARED:
    case MREQ_RDOWN:
    case MREQ_RDOWNNODATA:
      start_read(now, line, txn);
      break;
    case MREQ_DIRTYEVICT:
    case MREQ_CLEANEVICT:
      start_eviction(now, line, txn);
      break;
    case MREQ_CLEANEVICTNODATA: {
      /* Any other answer is logged and completes the eviction */
      int opcode = MGO;
      int state = MST_I;
      if (line->force_go) take_forced_grant(line, &opcode, &state);
      trackers[txn->tag].vio_mask = grant_violation_kinds(txn->opcode, opcode, state);
      trackers[txn->tag].vio_opcode = opcode;
      line->dut_dir = DIR_I;
      send_go(now, line, opcode, state, txn->tag);
      txn_done(line, txn);
      break;
    }
    default:
      start_uncached_write(now, line, txn);
      break;
  }
}

/* Peer and host side transactions */
/* An eviction of the line answered with a pull whose data has not arrived */
static int writeback_owed(line_t *line) {
  int i;

  for (i = 0; i < MAX_TRACKER_TAGS; i++)
    if (trackers[i].active && trackers[i].line == line &&
        is_eviction(trackers[i].opcode) && trackers[i].pull_sent &&
        trackers[i].wants_data)
      return 1;
  return 0;
}

static void finish_host_txn(uint64_t now, line_t *line, txn_t *txn) {
  int p;

  /* A snoop that follows an eviction's answer finds the line invalid and
     takes no data. Memory is current only once the write-back has arrived,
     so a transaction that reads memory waits for it. */
  if (txn->kind != TXN_FINAL && txn->kind != TXN_PEER_DROP && writeback_owed(line)) {
    model_trace(now, line, "host transaction kind %d waits for the write-back",
                txn->kind);
    txn->next = line->reads_after_writeback;
    line->reads_after_writeback = txn;
    return;
  }

  model_trace(now, line, "host transaction kind %d done, device %s", txn->kind,
              line->dut_dir == DIR_I ? "I" : line->dut_dir == DIR_S ? "S" : "E/M");

  switch (txn->kind) {
    case TXN_PEER_READ:
      check_memory(now, line, "Peer read");
      for (p = 0; p < cfg.peers; p++)
        if (line->peer_dir[p] == DIR_X) line->peer_dir[p] = DIR_S;
      line->peer_dir[txn->peer] = DIR_S;
      stat_add("peer_reads", 1);
      break;
    case TXN_PEER_READ_CUR:
      if (line->dut_dir != DIR_X) check_memory(now, line, "Peer current read");
      stat_add("peer_reads", 1);
      break;
    case TXN_PEER_WRITE: {
      uint8_t bytes[LINE_BYTES];
      uint64_t mask = 0;
      int b, handle;
      if (line->dut_dir != DIR_I)
        model_error("line %010llx: device still holds the line after SnpInv",
                    (unsigned long long)line->addr);
      check_memory(now, line, "Peer read for ownership");
      for (b = 0; b < LINE_BYTES; b++) bytes[b] = (uint8_t)rnd();
      switch (rnd() % 3) {
        case 0:
          mask = ~0ull;
          break;
        case 1:
          mask = ((uint64_t)rnd() << 32) | rnd();
          break;
        default: {
          int first = (int)(rnd() % LINE_BYTES);
          int count = 1 + (int)(rnd() % 8);
          for (b = first; b < first + count && b < LINE_BYTES; b++)
            mask |= 1ull << b;
        }
      }
      if (mask == 0) mask = 1;
      handle = version_add(line, mask, bytes, now);
      if (handle >= 0) version_end(line, handle, now, 0);
      for (b = 0; b < LINE_BYTES; b++)
        if ((mask >> b) & 1) {
          line->mem[b] = bytes[b];
          line->latest[b] = bytes[b];
        }
      for (p = 0; p < cfg.peers; p++) line->peer_dir[p] = DIR_I;
      line->peer_dir[txn->peer] = DIR_X;
      stat_add("peer_writes", 1);
      break;
    }
    case TXN_SNOOP_ONLY:
    case TXN_SNOOP_RAW:
      /* A transaction that broke the pending-snoop rule may finish before
         the other's forwarded data reaches memory, so it reads nothing */
      if (line->dut_dir != DIR_X && !txn->conflicting) check_memory(now, line, "Host read");
      break;
    case TXN_FINAL:
      if (line->dut_dir != DIR_I)
        model_error("line %010llx: device still holds the line after the "
                    "final SnpInv",
                    (unsigned long long)line->addr);
      break;
    default:
      break;
  }
  txn_done(line, txn);
}

static int snoops_needed(line_t *line, txn_t *txn) {
  switch (txn->kind) {
    case TXN_PEER_READ:
    case TXN_PEER_READ_CUR:
      return line->dut_dir == DIR_X ? 1 : 0;
    case TXN_PEER_WRITE:
      if (line->dut_dir == DIR_I) return 0;
      return rnd_permille(cfg.multi_snoop_permille) ? 2 : 1;
    case TXN_SNOOP_ONLY:
      if (txn->nsnoops > 0) return txn->nsnoops;
      if (!rnd_permille(cfg.multi_snoop_permille)) return 1;
      return cfg.snoops_max > 2 ? (int)rnd_range(2, (uint32_t)cfg.snoops_max) : 2;
    case TXN_FINAL:
      return 1;
    default:
      return 0;
  }
}

static int start_txn(uint64_t now, line_t *line, txn_t *txn) {
  int count, i;

  if (txn->kind == TXN_DUT_REQ) {
    start_dut_request(now, line, txn);
    return 1;
  }
  if (txn->kind == TXN_PEER_DROP) {
    line->peer_dir[txn->peer] = DIR_I;
    txn_done(line, txn);
    return 1;
  }

  count = snoops_needed(line, txn);
  if (count > free_snoop_tags()) return 0;
  txn->host_tag = host_tag_next;
  host_tag_next = (host_tag_next + 1) & ((1 << cfg.host_tag_bits) - 1);
  for (i = 0; i < count; i++) {
    int opcode;
    switch (txn->kind) {
      case TXN_PEER_READ:
        opcode = MSNP_DATA;
        break;
      case TXN_PEER_READ_CUR:
        opcode = MSNP_CUR;
        break;
      case TXN_SNOOP_ONLY:
        opcode = txn->nsnoops > 0 ? txn->snoop_opcodes[i] : (int)(rnd() % 3);
        break;
      case TXN_PEER_WRITE:
        opcode = (count == 2 && i == 0) ? (int)(rnd() % 2 ? MSNP_CUR : MSNP_DATA)
                                        : MSNP_INV;
        break;
      default:
        opcode = MSNP_INV;
        break;
    }
    send_snoop(now, line, txn, opcode);
  }
  if (count == 2) stat_add("snoop_pairs", 1);
  if (count > 2) stat_add("snoop_groups", 1);
  if (txn->snoops_pending == 0) finish_host_txn(now, line, txn);
  return 1;
}

static void queue_txn(uint64_t now, line_t *line, txn_t *txn) {
  txn->arrived = now;
  txn->next = NULL;
  if (line->queue_tail)
    line->queue_tail->next = txn;
  else
    line->queue_head = txn;
  line->queue_tail = txn;
  txns_live++;
  work_add(line);
}

/* Put a transaction at the head of its line's queue, ahead of a held request */
static void queue_txn_first(uint64_t now, line_t *line, txn_t *txn) {
  txn->arrived = now;
  txn->next = line->queue_head;
  line->queue_head = txn;
  if (line->queue_tail == NULL) line->queue_tail = txn;
  txns_live++;
  work_add(line);
}

static txn_t *new_txn(int kind) {
  txn_t *txn = (txn_t *)calloc(1, sizeof(txn_t));
  txn->kind = kind;
  return txn;
}

/* Advance one line: one new transaction a cycle at most */
static void line_advance(uint64_t now, line_t *line) {
  txn_t *txn;

  if (line->active != NULL || line->queue_head == NULL) return;
  if (line->raw_snoops > 0) return;
  if (line->hold_start && line->queue_head->kind == TXN_DUT_REQ) return;
  txn = line->queue_head;
  line->queue_head = txn->next;
  if (line->queue_head == NULL) line->queue_tail = NULL;
  line->active = txn;
  txn->started = 1;
  if (!start_txn(now, line, txn)) {
    line->active = NULL;
    txn->next = line->queue_head;
    line->queue_head = txn;
    if (line->queue_tail == NULL) line->queue_tail = txn;
  }
}

static void snoop_complete_check(uint64_t now, int tag) {
  snoop_entry_t *entry = &snoops[tag];
  txn_t *txn = entry->txn;
  line_t *line = entry->line;

  if (!entry->rsp_done) return;
  if (entry->data_expected && !entry->data_done) return;
  entry->active = 0;
  read_window_close(entry->sent_time);
  txn->snoops_pending--;
  if (txn->snoops_pending == 0) finish_host_txn(now, line, txn);
}

static void take_line_data_window(uint64_t start, uint64_t now, line_t *line,
                                  uint64_t mask, const uint8_t *data,
                                  const char *what) {
  int bad = 0, b;

  if (!bytes_legal(line, mask, data, start, now, &bad)) {
    model_error("%s for line %010llx at cycle %llu: byte %d is 0x%02x, not a "
                "value the line may hold (memory has 0x%02x)",
                what, (unsigned long long)line->addr, (unsigned long long)now,
                bad, data[bad], line->mem[bad]);
    return;
  }
  for (b = 0; b < LINE_BYTES; b++)
    if ((mask >> b) & 1) line->mem[b] = data[b];
}

static void take_line_data(uint64_t now, line_t *line, uint64_t mask,
                           const uint8_t *data, const char *what) {
  take_line_data_window(now, now, line, mask, data, what);
}

/* RspVFwdV keeps the line modified, so the device may perform accelerator
   writes between the snoop and the arrival of its data */
static void take_snoop_data(const snoop_entry_t *entry, uint64_t arrival,
                            uint64_t mask, const uint8_t *data) {
  if (entry->rsp_opcode == MRSP_VFWDV)
    take_line_data_window(entry->sent_time,
                          arrival < entry->rsp_time ? arrival : entry->rsp_time,
                          entry->line, mask, data, "Snoop data");
  else
    take_line_data(arrival, entry->line, mask, data, "Snoop data");
}

static int response_allowed(int snoop, int rsp) {
  switch (snoop) {
    case MSNP_DATA:
      return rsp == MRSP_IHITI || rsp == MRSP_SHITSE || rsp == MRSP_IHITSE ||
             rsp == MRSP_SFWDM || rsp == MRSP_IFWDM;
    case MSNP_INV:
      return rsp == MRSP_IHITI || rsp == MRSP_IHITSE || rsp == MRSP_IFWDM;
    default:
      return rsp == MRSP_IHITI || rsp == MRSP_VHITV || rsp == MRSP_VFWDV;
  }
}

static const char *rsp_name(int rsp);
static const char *snoop_name(int snoop);
static const char *req_name(int opcode) {
  static const char *names[] = {"RdShared",   "RdOwn",           "RdOwnNoData",
                                "DirtyEvict", "CleanEvict",      "CleanEvictNoData",
                                "WrInv"};
  return opcode >= 0 && opcode <= 6 ? names[opcode] : "unknown";
}

static const char *go_name(int opcode, int state) {
  static const char *states[] = {"GO-I", "GO-S", "GO-E", "GO-M", "GO-Err"};
  if (opcode == MGO_WRITEPULL) return "GO_WritePull";
  if (opcode == MGO_WRITEPULL_DROP) return "GO_WritePull_Drop";
  return state >= 0 && state <= 4 ? states[state] : "GO-unknown";
}

static const char *rsp_name(int rsp) {
  static const char *names[] = {"RspIHitI",  "RspVHitV", "RspIHitSE", "RspSHitSE",
                                "RspSFwdM", "RspIFwdM", "RspVFwdV"};
  return rsp >= 0 && rsp <= 6 ? names[rsp] : "unknown";
}

static const char *snoop_name(int snoop) {
  static const char *names[] = {"SnpData", "SnpInv", "SnpCur"};
  return snoop >= 0 && snoop <= 2 ? names[snoop] : "unknown";
}

/* Exact data of a line whose every write is known */
static void strict_line_check(uint64_t now, line_t *line, const uint8_t *data,
                              const char *what) {
  int b;

  if (!cfg.strict || line->latest_unknown) return;
  for (b = 0; b < LINE_BYTES; b++)
    if (data[b] != line->latest[b]) {
      model_error("%s for line %010llx at cycle %llu: byte %d is 0x%02x, the "
                  "latest write left 0x%02x",
                  what, (unsigned long long)line->addr,
                  (unsigned long long)now, b, data[b], line->latest[b]);
      return;
    }
}

static tracker_entry_t *entry_of_line(line_t *line) {
  int i;

  for (i = 0; i < MAX_TRACKER_TAGS; i++)
    if (trackers[i].active && trackers[i].line == line) return &trackers[i];
  return NULL;
}

/* Row of the snoop response table the device should answer from */
static int view_row(line_t *line) {
  tracker_entry_t *entry = entry_of_line(line);

  if (line->evicting)
    return line->evict_stale ? VIEW_I : line->evict_dirty ? VIEW_M : VIEW_S;
  if (entry != NULL && is_read_request(entry->opcode) && !entry->granted)
    return entry->opcode == MREQ_RDOWNNODATA ? line->dev_state : VIEW_I;

  /* Granted E with accelerator writes waiting answers as M */
  if (line->dev_state == VIEW_E && line->writes_open > 0) return VIEW_M;
  return line->dev_state;
}

static int expected_response(int row, int snoop) {
  switch (row) {
    case VIEW_I:
      return MRSP_IHITI;
    case VIEW_M:
      return snoop == MSNP_DATA ? MRSP_SFWDM
             : snoop == MSNP_INV ? MRSP_IFWDM
                                 : MRSP_VFWDV;
    default:
      return snoop == MSNP_DATA ? MRSP_SHITSE
             : snoop == MSNP_INV ? MRSP_IHITSE
                                 : MRSP_VHITV;
  }
}

static void view_after_response(line_t *line, int rsp) {
  if (line->evicting) {
    if (rsp == MRSP_IFWDM || rsp == MRSP_SFWDM || rsp == MRSP_IHITSE ||
        rsp == MRSP_IHITI)
      line->evict_stale = 1;
    return;
  }
  if (rsp == MRSP_IHITI || rsp == MRSP_IHITSE || rsp == MRSP_IFWDM)
    line->dev_state = VIEW_I;
  else if (rsp == MRSP_SHITSE || rsp == MRSP_SFWDM)
    line->dev_state = VIEW_S;
}

/* Device to host channels */
void host_d2h_req(uint64_t now, int opcode, uint64_t addr, int tag) {
  line_t *line = line_get(addr);
  tracker_entry_t *entry;
  tracker_entry_t *other;
  txn_t *txn;

  if (tag < 0 || tag >= MAX_TRACKER_TAGS) {
    model_error("request tag %d out of range", tag);
    return;
  }
  entry = &trackers[tag];
  if (entry->active) {
    model_error("request on tag %d for line %010llx while the tag is still in "
                "use for line %010llx",
                tag, (unsigned long long)addr,
                (unsigned long long)entry->line->addr);
    return;
  }

  /* One request a line, evictions included; an eviction whose write-pull
     went out may send its data in the cycle of the new request */
  other = entry_of_line(line);
  if (other != NULL &&
      !(is_eviction(other->opcode) && other->pull_sent && other->wants_data))
    model_error("%s on tag %d for line %010llx while %s on tag %d for the "
                "line is still outstanding",
                req_name(opcode), tag, (unsigned long long)addr,
                req_name(other->opcode), (int)(other - trackers));
  else if (other != NULL)
    line->early_request = now;

  memset(entry, 0, sizeof(*entry));
  entry->active = 1;
  entry->line = line;
  entry->opcode = opcode;

  line->requests++;
  line->last_request = opcode;
  if (is_eviction(opcode)) {
    line->evicting = 1;
    line->evict_dirty = opcode == MREQ_DIRTYEVICT;
    line->evict_stale = 0;
    line->dev_state = VIEW_I;
    last_evict_line = addr;
    evictions_seen++;
  }

  model_trace(now, line, "device %s tag %d", req_name(opcode), tag);
  txn = new_txn(TXN_DUT_REQ);
  txn->opcode = opcode;
  txn->tag = tag;
  entry->txn = txn;
  queue_txn(now, line, txn);
  stat_add("device_requests", 1);
}

void host_d2h_rsp(uint64_t now, int opcode, int tag) {
  snoop_entry_t *entry;
  tracker_entry_t *pending;
  line_t *line;
  int checked;
  int grant_decided;

  if (tag < 0 || tag >= MAX_SNOOP_TAGS || !snoops[tag].active ||
      !snoops[tag].sent || snoops[tag].rsp_done) {
    model_error("%s on snoop tag %d, which has no snoop awaiting a response",
                rsp_name(opcode), tag);
    return;
  }
  entry = &snoops[tag];
  line = entry->line;
  checked = !entry->txn->no_directory;
  pending = entry_of_line(line);
  grant_decided = pending != NULL && is_read_request(pending->opcode) &&
                  pending->go_pending && !pending->granted;
  model_trace(now, line, "device %s to %s tag %d", rsp_name(opcode),
              snoop_name(entry->opcode), tag);
  entry->rsp_done = 1;
  entry->rsp_opcode = opcode;
  entry->rsp_time = now;
  line->responses++;
  line->last_response = opcode;
  stat_record_latency("snoop_response", (int64_t)(now - entry->sent_time));

  if (!response_allowed(entry->opcode, opcode))
    model_error("%s answered with %s for line %010llx", snoop_name(entry->opcode),
                rsp_name(opcode), (unsigned long long)line->addr);
  if (checked && (opcode == MRSP_SFWDM || opcode == MRSP_IFWDM ||
                  opcode == MRSP_VFWDV) &&
      line->dut_dir != DIR_X)
    model_error("%s for line %010llx, which the device does not own",
                rsp_name(opcode), (unsigned long long)line->addr);
  if (checked && (opcode == MRSP_SHITSE || opcode == MRSP_IHITSE ||
                  opcode == MRSP_VHITV) &&
      line->dut_dir == DIR_I)
    model_error("%s for line %010llx, which the device does not hold",
                rsp_name(opcode), (unsigned long long)line->addr);

  /* Exact response from the device view */
  if (checked && cfg.strict) {
    int expected = expected_response(view_row(line), entry->opcode);
    if (opcode != expected)
      model_error("%s to line %010llx answered %s, the device view expects %s",
                  snoop_name(entry->opcode), (unsigned long long)line->addr,
                  rsp_name(opcode), rsp_name(expected));
  }
  if (checked) view_after_response(line, opcode);

  /* A snoop that passed a decided grant found the read not yet granted. The
     directory already holds the grant's state, which the device takes when
     the grant arrives, so the response leaves it as it is. */
  if (checked && !grant_decided) switch (opcode) {
    case MRSP_IHITI:
    case MRSP_IHITSE:
    case MRSP_IFWDM:
      line->dut_dir = DIR_I;
      break;
    case MRSP_SHITSE:
    case MRSP_SFWDM:
      line->dut_dir = DIR_S;
      break;
    default:
      break;
  }
  if (opcode == MRSP_SFWDM || opcode == MRSP_IFWDM)
    line->forwarded_since_grant = 1;
  entry->data_expected =
      opcode == MRSP_SFWDM || opcode == MRSP_IFWDM || opcode == MRSP_VFWDV;

  if (entry->early_data) {
    if (!entry->data_expected) {
      model_error("snoop data on tag %d with response %s, which carries none",
                  tag, rsp_name(opcode));
    } else if (!entry->early_bogus) {
      strict_line_check(entry->early_time, line, entry->early_bytes,
                        "Snoop data");
      take_snoop_data(entry, entry->early_time, entry->early_mask,
                      entry->early_bytes);
    }
  }
  snoop_complete_check(now, tag);
}

void host_d2h_data(uint64_t now, int tag, int is_snoop, int bogus, uint64_t mask,
                   const uint8_t *data) {
  if (is_snoop) {
    snoop_entry_t *entry;
    if (tag < 0 || tag >= MAX_SNOOP_TAGS || !snoops[tag].active ||
        !snoops[tag].sent || snoops[tag].data_done ||
        (snoops[tag].rsp_done && !snoops[tag].data_expected)) {
      model_error("snoop data on tag %d, which expects none", tag);
      return;
    }
    entry = &snoops[tag];
    model_trace(now, entry->line, "device snoop data tag %d bogus %d", tag, bogus);
    entry->data_done = 1;
    if (bogus) model_error("snoop data on tag %d has the bogus bit set", tag);
    if (!bogus && mask != ~0ull)
      model_error("snoop data on tag %d has a partial byte mask", tag);
    if (!entry->rsp_done) {
      entry->early_data = 1;
      entry->early_bogus = bogus;
      entry->early_mask = mask;
      entry->early_time = now;
      memcpy(entry->early_bytes, data, LINE_BYTES);
      return;
    }
    if (!bogus) {
      strict_line_check(now, entry->line, data, "Snoop data");
      take_snoop_data(entry, now, mask, data);
    }
    snoop_complete_check(now, tag);
    return;
  }

  if (tag < 0 || tag >= MAX_TRACKER_TAGS || !trackers[tag].active ||
      !trackers[tag].wants_data || !trackers[tag].pull_sent) {
    model_error("write data on tag %d, which has no write-pull outstanding", tag);
    return;
  }
  {
    tracker_entry_t *entry = &trackers[tag];
    line_t *line = entry->line;
    txn_t *txn = entry->txn;

    model_trace(now, line, "device write data tag %d bogus %d mask %016llx", tag,
                bogus, (unsigned long long)mask);

    if (entry->opcode == MREQ_WRINV) {
      if (bogus)
        model_error("WrInv data for line %010llx has the bogus bit set",
                    (unsigned long long)line->addr);
      else
        take_line_data(now, line, mask, data, "WrInv data");
      stat_add("uncached_writes", 1);
    } else {
      line->writebacks++;
      line->last_bogus = bogus;
      if (line->early_request != 0 && line->early_request < now)
        model_error("request for line %010llx in cycle %llu, before the data "
                    "of its eviction",
                    (unsigned long long)line->addr,
                    (unsigned long long)line->early_request);
      line->early_request = 0;
      if (entry->expect_bogus && !bogus) {
        model_error("write-back of line %010llx without the bogus bit, after a "
                    "snoop invalidated or forwarded it",
                    (unsigned long long)line->addr);
      } else if (!entry->ignore_content) {
        if (bogus) {
          model_error("write-back of owned line %010llx marked bogus, so its "
                      "data is lost",
                      (unsigned long long)line->addr);
        } else if (mask != ~0ull) {
          model_error("write-back of line %010llx has a partial byte mask",
                      (unsigned long long)line->addr);
        } else {
          strict_line_check(now, line, data, "Write-back data");
          take_line_data(now, line, mask, data, "Write-back data");
        }
      }
    }
    entry->active = 0;
    if (txn != NULL) txn_done(line, txn);
    while (line->reads_after_writeback != NULL && !writeback_owed(line)) {
      txn_t *waiting = line->reads_after_writeback;
      line->reads_after_writeback = waiting->next;
      waiting->next = NULL;
      finish_host_txn(now, line, waiting);
    }
  }
}

/* Host to device channels */
int host_peek(uint64_t now, int channel, message_t **out) {
  queue_t *queue = &queues[channel];
  int best = -1, i;

  scan_id++;
  for (i = 0; i < queue->used; i++) {
    message_t *message = &queue->items[i];
    line_t *line = message->line;
    if (line->scan_mark == scan_id) continue;
    line->scan_mark = scan_id;
    if (message->ready > now) continue;
    if (channel == CH_SNOOP && line->go_sent < message->wait_go) continue;
    if (channel == CH_RSP && !message->orphan && line->early_snoops > 0) continue;
    if (channel == CH_RSP && !message->orphan && line->hold_go &&
        !(line->go_release != 0 && now >= line->go_release))
      continue;
    if (channel == CH_DATA && !message->orphan && line->hold_data &&
        !(line->data_release != 0 && now >= line->data_release))
      continue;
    if (best < 0 || message->ready < queue->items[best].ready) best = i;
  }
  queue->chosen = best;
  if (best < 0) return 0;
  *out = &queue->items[best];
  return 1;
}

static int view_of_grant(int state) {
  return state == MST_S ? VIEW_S
         : state == MST_E ? VIEW_E
         : state == MST_M ? VIEW_M
                          : VIEW_I;
}

void host_pop(uint64_t now, int channel) {
  queue_t *queue = &queues[channel];
  message_t message;
  tracker_entry_t *entry;

  if (queue->chosen < 0 || queue->chosen >= queue->used) {
    model_error("host driver sent a message on channel %d that was not offered",
                channel);
    return;
  }
  message = queue->items[queue->chosen];
  memmove(&queue->items[queue->chosen], &queue->items[queue->chosen + 1],
          (size_t)(queue->used - queue->chosen - 1) * sizeof(message_t));
  queue->used--;
  queue->chosen = -1;

  if (channel == CH_SNOOP)
    model_trace(now, message.line, "host %s tag %d host tag %d",
                snoop_name(message.opcode), message.tag, message.host_tag);
  else if (channel == CH_RSP)
    model_trace(now, message.line, "host %s tag %d%s",
                go_name(message.opcode, message.state), message.tag,
                message.orphan ? " (no entry)" : "");
  else
    model_trace(now, message.line, "host data tag %d%s", message.tag,
                message.orphan ? " (no entry)" : "");
  if (message.orphan) return;

  switch (channel) {
    case CH_SNOOP:
      snoops[message.tag].sent = 1;
      snoops[message.tag].sent_time = now;
      read_window_open(now);
      if (message.line->go_after_snoop > 0) {
        message.line->go_release = now + (uint64_t)message.line->go_after_snoop;
        message.line->go_after_snoop = 0;
      }
      break;
    case CH_RSP: {
      queue_t *snoop_queue = &queues[CH_SNOOP];
      int i;

      /* Snoops held for this grant go a set number of cycles after it */
      message.line->go_sent++;
      for (i = 0; i < snoop_queue->used; i++)
        if (snoop_queue->items[i].line == message.line &&
            snoop_queue->items[i].after_go > 0) {
          snoop_queue->items[i].ready = now + (uint64_t)snoop_queue->items[i].after_go - 1;
          snoop_queue->items[i].after_go = 0;
        }
      entry = &trackers[message.tag];
      if (message.line->go_release != 0) {
        message.line->hold_go = 0;
        message.line->go_release = 0;
      }
      if (message.line->data_after_go > 0) {
        message.line->data_release = now + (uint64_t)message.line->data_after_go;
        message.line->data_after_go = 0;
      }
      if (entry->outcome_err) record_err_grant(now, message.line);
      if (entry->vio_mask != 0)
        violation_expect(entry->vio_mask, CH_RSP, entry->vio_opcode,
                         message.tag, 0, message.line->addr);
      if (entry->discard_vio)
        violation_expect(1 << VIO_DIRTY_DISCARD, CH_RSP, MGO_WRITEPULL_DROP,
                         message.tag, 0, message.line->addr);

      /* Device view */
      if (is_read_request(entry->opcode)) {
        entry->granted = 1;
        message.line->dev_state = view_of_grant(entry->outcome_state);
      } else if (is_eviction(entry->opcode)) {
        message.line->evicting = 0;
      } else {
        message.line->dev_state = VIEW_I;
      }

      entry->go_pending = 0;
      if (entry->wants_data) {
        entry->pull_sent = 1;
        entry->pull_time = now;
      } else if (!entry->data_pending) {
        entry->active = 0;
      }
      break;
    }
    default:
      message.line->data_sent++;
      if (message.line->data_release != 0) {
        message.line->hold_data = 0;
        message.line->data_release = 0;
      }
      entry = &trackers[message.tag];
      entry->data_pending = 0;
      if (!entry->go_pending) entry->active = 0;
      break;
  }
}

/* Per-cycle work */
void host_tick(uint64_t now) {
  int i;

  current_cycle = now;
  if (!final_mode && pool_used > 0 && txns_live < cfg.queue_limit) {
    if (cfg.peers > 0 && rnd_permille(cfg.peer_permille)) {
      line_t *line = pool[rnd() % (uint32_t)pool_used];
      uint32_t pick = rnd() % 20;
      txn_t *txn = new_txn(pick < 7    ? TXN_PEER_READ
                           : pick < 9  ? TXN_PEER_READ_CUR
                           : pick < 18 ? TXN_PEER_WRITE
                                       : TXN_PEER_DROP);
      txn->peer = (int)(rnd() % (uint32_t)cfg.peers);
      queue_txn(now, line, txn);
    }
    if (rnd_permille(cfg.snoop_permille)) {
      line_t *line = pool[rnd() % (uint32_t)pool_used];
      queue_txn(now, line, new_txn(TXN_SNOOP_ONLY));
    }
  }

  for (i = 0; i < work_used; i++) line_advance(now, work[i]);
  for (i = 0; i < work_used;)
    if (work[i]->active == NULL && work[i]->queue_head == NULL)
      work[i] = work[--work_used];
    else
      i++;

  for (i = 0; i < cfg.snoop_tags; i++) {
    snoop_entry_t *entry = &snoops[i];
    /* Forwarded data may wait for a fill the host has not sent yet, so only
       the response is held to the snoop bound */
    if (entry->active && entry->sent && !entry->late_reported &&
        ((!entry->rsp_done && now - entry->sent_time > (uint64_t)cfg.snoop_bound) ||
         (entry->data_expected && !entry->data_done &&
          now - entry->sent_time > (uint64_t)cfg.writepull_bound))) {
      entry->late_reported = 1;
      model_error("%s to line %010llx on tag %d: %s not within %d cycles",
                  snoop_name(entry->opcode),
                  (unsigned long long)entry->line->addr, i,
                  entry->rsp_done ? "data" : "response",
                  entry->rsp_done ? cfg.writepull_bound : cfg.snoop_bound);
    }
  }
  for (i = 0; i < MAX_TRACKER_TAGS; i++) {
    tracker_entry_t *entry = &trackers[i];
    if (entry->active && entry->pull_sent && !entry->late_reported &&
        now - entry->pull_time > (uint64_t)cfg.writepull_bound) {
      entry->late_reported = 1;
      model_error("no data for the write-pull of line %010llx on tag %d "
                  "within %d cycles",
                  (unsigned long long)entry->line->addr, i,
                  cfg.writepull_bound);
    }
  }
}

/* Device reset: the host abandons everything with the device */
void host_reset(uint64_t now) {
  int c, i;

  for (c = 0; c < CH_COUNT; c++) queues[c].used = 0;
  for (i = 0; i < MAX_SNOOP_TAGS; i++) snoops[i].active = 0;
  for (i = 0; i < MAX_TRACKER_TAGS; i++) trackers[i].active = 0;
  for (i = 0; i < line_count(); i++) {
    line_t *line = line_at(i);
    txn_t *txn = line->queue_head;
    while (txn != NULL) {
      txn_t *next = txn->next;
      free(txn);
      txn = next;
    }
    if (line->active != NULL) free(line->active);
    line->active = NULL;
    txn = line->reads_after_writeback;
    while (txn != NULL) {
      txn_t *next = txn->next;
      free(txn);
      txn = next;
    }
    line->reads_after_writeback = NULL;
    line->queue_head = line->queue_tail = NULL;
    line->dut_dir = DIR_I;
    line->forwarded_since_grant = 0;
    line->go_enqueued = line->go_sent = 0;
    line->hold_start = line->hold_go = line->hold_data = 0;
    line->go_release = 0;
    line->go_after_snoop = 0;
    line->data_release = 0;
    line->data_after_go = 0;
    line->force_go = 0;
    line->raw_snoops = 0;
    line->early_snoops = 0;
    line->dev_state = VIEW_I;
    line->evicting = 0;
    line->writes_open = 0;
    line->latest_unknown = 0;
    line->early_request = 0;
    memcpy(line->latest, line->mem, LINE_BYTES);
  }
  vio_used = 0;
  work_used = 0;
  txns_live = 0;
  line_reset_all(now);
  stat_add("device_resets", 1);
}

int host_idle(void) {
  int c, i;

  if (txns_live != 0) return 0;
  for (c = 0; c < CH_COUNT; c++)
    if (queues[c].used != 0) return 0;
  for (i = 0; i < MAX_SNOOP_TAGS; i++)
    if (snoops[i].active) return 0;
  for (i = 0; i < MAX_TRACKER_TAGS; i++)
    if (trackers[i].active) return 0;
  return 1;
}

int host_busy_count(void) { return txns_live; }

void host_final_begin(uint64_t now) {
  int i;

  final_mode = 1;
  for (i = 0; i < pool_used; i++) queue_txn(now, pool[i], new_txn(TXN_FINAL));
}

void host_final_check(uint64_t now) {
  int i;

  for (i = 0; i < MAX_SNOOP_TAGS; i++)
    if (snoops[i].active)
      model_error("%s to line %010llx on tag %d never completed (%s)",
                  snoop_name(snoops[i].opcode),
                  (unsigned long long)snoops[i].line->addr, i,
                  !snoops[i].sent       ? "not sent"
                  : !snoops[i].rsp_done ? "no response"
                                        : "no data");
  for (i = 0; i < MAX_TRACKER_TAGS; i++)
    if (trackers[i].active)
      model_error("request on tag %d for line %010llx never completed", i,
                  (unsigned long long)trackers[i].line->addr);
  if (txns_live != 0)
    model_error("%d host transactions still open at the end", txns_live);
  for (i = 0; i < vio_used; i++)
    model_error("violation log entry kind mask %#x on channel %d tag %d was "
                "expected but never read from the log",
                vio_queue[i].kind_mask, vio_queue[i].channel, vio_queue[i].tag);
  for (i = 0; i < line_count(); i++) check_memory(now, line_at(i), "Final memory");
}

/* Directed peer and snoop-only transactions */
void host_peer_txn(uint64_t addr, int kind, int peer) {
  static const int kinds[] = {TXN_PEER_READ, TXN_PEER_READ_CUR, TXN_PEER_WRITE};
  txn_t *txn;

  if (kind < 0 || kind > 2 || peer < 0 || peer >= MAX_PEERS) {
    model_error("peer transaction kind %d for peer %d is not supported", kind,
                peer);
    return;
  }
  txn = new_txn(kinds[kind]);
  txn->peer = peer;
  queue_txn(current_cycle, line_get(addr), txn);
}

void host_snoop_txn(uint64_t addr, int opcode) {
  txn_t *txn = new_txn(TXN_SNOOP_ONLY);

  txn->nsnoops = 1;
  txn->snoop_opcodes[0] = opcode;
  queue_txn(current_cycle, line_get(addr), txn);
}

/* Accelerator writes, for the device view */
void host_axi_write_begin(line_t *line, uint64_t mask, const uint8_t *data) {
  int b;

  line->writes_open++;
  for (b = 0; b < LINE_BYTES; b++)
    if ((mask >> b) & 1) line->latest[b] = data[b];
}

void host_axi_write_end(line_t *line, int slverr) {
  if (line->writes_open > 0) line->writes_open--;

  /* An SLVERR burst may or may not have written its bytes */
  if (slverr)
    line->latest_unknown = 1;
  else if (line->dev_state == VIEW_E)
    line->dev_state = VIEW_M;
}

/* Expected violation log entries, in the order the device should log them */
void violation_expect(int kind_mask, int channel, int opcode, int tag,
                      int line_valid, uint64_t line) {
  if (vio_used == VIO_KEEP) {
    model_error("more than %d violations expected at once", VIO_KEEP);
    return;
  }
  vio_queue[vio_used].kind_mask = kind_mask;
  vio_queue[vio_used].channel = channel;
  vio_queue[vio_used].opcode = opcode;
  vio_queue[vio_used].tag = tag;
  vio_queue[vio_used].line_valid = line_valid;
  vio_queue[vio_used].line = line;
  vio_used++;
}

/* One entry read from VLOG_INFO and VLOG_ADDR against the oldest expected */
static void vlog_check(uint32_t info, uint64_t byte_addr) {
  int kind = (int)(info & 7u);
  int channel = (int)((info >> 3) & 7u);
  int opcode = (int)((info >> 6) & 15u);
  int tag = (int)((info >> 10) & 255u);
  int line_valid = (int)((info >> 18) & 1u);
  vio_expect_t expect;

  if (vio_used == 0) {
    model_error("violation log holds kind %d channel %d opcode %d tag %d, "
                "which no message caused",
                kind, channel, opcode, tag);
    return;
  }
  expect = vio_queue[0];
  memmove(&vio_queue[0], &vio_queue[1], (size_t)(vio_used - 1) * sizeof(vio_expect_t));
  vio_used--;

  if (!((expect.kind_mask >> kind) & 1))
    model_error("violation log entry has kind %d, expected kind mask %#x", kind,
                expect.kind_mask);
  if (channel != expect.channel)
    model_error("violation log entry of kind %d has channel %d, expected %d",
                kind, channel, expect.channel);
  if (expect.opcode >= 0 && opcode != expect.opcode)
    model_error("violation log entry of kind %d has opcode %d, expected %d",
                kind, opcode, expect.opcode);
  if (expect.tag >= 0 && tag != expect.tag)
    model_error("violation log entry of kind %d has tag %d, expected %d", kind,
                tag, expect.tag);
  if (expect.line_valid > 0 && !line_valid)
    model_error("violation log entry of kind %d has no line, expected line "
                "%010llx",
                kind, (unsigned long long)expect.line);
  if (expect.line_valid >= 0 && line_valid && (byte_addr >> 6) != expect.line)
    model_error("violation log entry of kind %d names line %010llx, expected "
                "%010llx",
                kind, (unsigned long long)(byte_addr >> 6),
                (unsigned long long)expect.line);
}

static int free_tracker_tag(void) {
  int tag;

  for (tag = MAX_TRACKER_TAGS / 2 - 1; tag >= 0; tag--)
    if (!trackers[tag].active) return tag;
  return 0;
}

static void inject_snoops(uint64_t now, line_t *line) {
  int opcodes[2 + INJECT_MAX];
  int count = 0;
  uint64_t first_ready = 0;
  txn_t *txn = NULL;
  int i;

  opcodes[count++] = script.snoop_first;
  if (script.snoop_second >= 0) opcodes[count++] = script.snoop_second;
  for (i = 0; i < script.snoop_more_count; i++) opcodes[count++] = script.snoop_more[i];

  if (free_snoop_tags() < count) {
    model_error("no free snoop tag to inject a snoop on line %010llx",
                (unsigned long long)line->addr);
    return;
  }
  for (i = 0; i < count; i++) {
    message_t *message;
    if (i == 0 || (i == 1 && script.snoop_conflict)) {
      txn = new_txn(TXN_SNOOP_RAW);
      txn->arrived = now;
      txn->started = 1;
      txn->host_tag = host_tag_next;
      host_tag_next = (host_tag_next + 1) & ((1 << cfg.host_tag_bits) - 1);
      txn->blocks_line = !script.snoop_overtake;
      txn->no_directory = script.snoop_overtake;
      txn->conflicting = i == 1;
      txn->before_go = script.snoop_before_go;
      if (txn->blocks_line) line->raw_snoops++;
      if (txn->before_go) line->early_snoops++;
      txns_live++;
      work_add(line);
    }
    message = send_snoop(now, line, txn, opcodes[i]);
    if (i == 0) message->wire_opcode = script.snoop_wire;

    /* A gap spaces the snoops on the wire by that many idle cycles. The host
       driver offers a message first in the tick after the command, so the
       first snoop is made ready there too. */
    if (script.snoop_gap >= 0) {
      if (i == 0 && message->ready < now + 1) message->ready = now + 1;
      if (i == 0) first_ready = message->ready;
      else message->ready = first_ready + (uint64_t)i * (uint64_t)(script.snoop_gap + 1);
    }

    /* Unknown opcodes and a second host transaction are logged */
    if (i == 0 && script.snoop_wire > MSNP_CUR)
      violation_expect(1 << VIO_BAD_OPCODE, CH_SNOOP, script.snoop_wire,
                       message->tag, 1, line->addr);
    if (i == 1 && script.snoop_conflict)
      violation_expect(1 << VIO_SNOOP_CONFLICT, CH_SNOOP, script.snoop_second,
                       message->tag, 1, line->addr);

    /* An overtaking snoop ignores grants not yet sent. A snoop sent before
       the grant also passes the grants the host has not sent, and those then
       wait until it is complete, so both ordering rules hold. */
    if (script.snoop_overtake || script.snoop_before_go) message->wait_go = line->go_sent;

    /* A snoop after the line's next grant waits until that grant is sent */
    if (script.snoop_after_go >= 0) {
      message->wait_go = line->go_sent + 1;
      message->ready = FAR_FUTURE;
      message->after_go = script.snoop_after_go + 1;
    }
  }
  if (script.snoop_overtake) line->go_after_snoop = script.go_after_snoop;
  if (count == 2) stat_add("snoop_pairs", 1);

  script.snoop_second = -1;
  script.snoop_more_count = 0;
  script.snoop_gap = -1;
  script.snoop_wire = -1;
  script.snoop_conflict = 0;
  script.snoop_overtake = 0;
  script.go_after_snoop = 0;
  script.snoop_before_go = 0;
  script.snoop_after_go = -1;
}

/* Peer transaction started by a test, optionally ahead of a held request */
static void inject_peer(line_t *line, int kind) {
  txn_t *txn = new_txn(kind);

  if (script.peer < 0 || script.peer >= cfg.peers) {
    model_error("peer %d named by a test, but the model has %d peers", script.peer,
                cfg.peers);
    free(txn);
    return;
  }
  txn->peer = script.peer;
  if (script.peer_ahead)
    queue_txn_first(current_cycle, line, txn);
  else
    queue_txn(current_cycle, line, txn);
  script.peer_ahead = 0;
}

static void inject_orphan(uint64_t now, int channel, int opcode, int state) {
  line_t *line = line_get(ORPHAN_LINE);
  int tag = script.orphan_tag >= 0 ? script.orphan_tag : free_tracker_tag();
  message_t *message = enqueue(now, channel, line);

  if (channel == CH_RSP) line->go_enqueued--;
  message->orphan = 1;
  message->opcode = opcode;
  message->state = state;
  message->tag = tag;
  memcpy(message->data, line->mem, LINE_BYTES);
  violation_expect(1 << VIO_NO_ENTRY, channel, channel == CH_RSP ? opcode : -1,
                   tag, -1, 0);
  script.orphan_tag = -1;
}

/* Scenario commands, by name; value is a line address for the per-line ones */
int host_command(uint64_t now, const char *name, int value) {
  line_t *line = line_get((uint64_t)(uint32_t)value);
  static const struct {
    const char *name;
    int *field;
  } params[] = {
      {"go_opcode", &script.go_opcode},
      {"go_state", &script.go_state},
      {"snoop_first", &script.snoop_first},
      {"snoop_second", &script.snoop_second},
      {"snoop_wire", &script.snoop_wire},
      {"snoop_conflict", &script.snoop_conflict},
      {"snoop_overtake", &script.snoop_overtake},
      {"go_after_snoop", &script.go_after_snoop},
      {"snoop_before_go", &script.snoop_before_go},
      {"data_delay", &script.data_delay},
      {"orphan_tag", &script.orphan_tag},
      {"vio_kind", &script.vio_kind},
      {"vio_channel", &script.vio_channel},
      {"vio_opcode", &script.vio_opcode},
      {"vio_tag", &script.vio_tag},
      {"snoop_gap", &script.snoop_gap},
      {"peer", &script.peer},
      {"peer_ahead", &script.peer_ahead},
      {"snoop_after_go", &script.snoop_after_go},
  };
  size_t i;

  (void)now;
  for (i = 0; i < sizeof(params) / sizeof(params[0]); i++)
    if (strcmp(params[i].name, name) == 0) {
      *params[i].field = value;
      return 1;
    }

  if (strcmp(name, "vio_line") == 0) {
    script.vio_line = value;
  } else if (strcmp(name, "hold_start") == 0) {
    line->hold_start = 1;
    work_add(line);
  } else if (strcmp(name, "release_start") == 0) {
    line->hold_start = 0;
  } else if (strcmp(name, "hold_go") == 0) {
    line->hold_go = 1;
  } else if (strcmp(name, "release_go") == 0) {
    line->hold_go = 0;
    line->go_release = 0;
  } else if (strcmp(name, "hold_data") == 0) {
    line->hold_data = 1;
  } else if (strcmp(name, "release_data") == 0) {
    line->hold_data = 0;
  } else if (strcmp(name, "data_after_go") == 0) {
    line->hold_data = 1;
    line->data_after_go = script.data_delay;
  } else if (strcmp(name, "force_go") == 0) {
    line->force_go = 1;
    line->force_opcode = script.go_opcode;
    line->force_state = script.go_state;
  } else if (strcmp(name, "snoop_more") == 0) {
    if (script.snoop_more_count == INJECT_MAX)
      model_error("more than %d further snoops for one injection", INJECT_MAX);
    else
      script.snoop_more[script.snoop_more_count++] = value;
  } else if (strcmp(name, "inject_snoop") == 0) {
    inject_snoops(current_cycle, line);
  } else if (strcmp(name, "peer_read") == 0) {
    inject_peer(line, TXN_PEER_READ);
  } else if (strcmp(name, "peer_write") == 0) {
    inject_peer(line, TXN_PEER_WRITE);
  } else if (strcmp(name, "orphan_go") == 0) {
    inject_orphan(current_cycle, CH_RSP, value >> 3, value & 7);
  } else if (strcmp(name, "orphan_data") == 0) {
    inject_orphan(current_cycle, CH_DATA, 0, 0);
  } else if (strcmp(name, "expect_violation") == 0) {
    violation_expect(1 << script.vio_kind, script.vio_channel, script.vio_opcode,
                     script.vio_tag, script.vio_line >= 0 ? 1 : -1,
                     (uint64_t)script.vio_line);
    script.vio_opcode = -1;
    script.vio_tag = -1;
    script.vio_line = -1;
  } else if (strcmp(name, "vlog_info") == 0) {
    vlog_info_value = (uint32_t)value;
  } else if (strcmp(name, "vlog_addr_lo") == 0) {
    vlog_addr_lo_value = (uint32_t)value;
  } else if (strcmp(name, "vlog_addr_hi") == 0) {
    vlog_check(vlog_info_value,
               ((uint64_t)(uint32_t)value << 32) | vlog_addr_lo_value);
  } else if (strcmp(name, "vlog_count") == 0) {
    if (value != vio_used)
      model_error("violation log holds %d entries, %d expected", value,
                  vio_used);
  } else {
    return 0;
  }
  return 1;
}

/* Per-line and host queries for the tests */
long long host_query(const char *name, long long which) {
  line_t *line = line_get((uint64_t)which);
  tracker_entry_t *entry;

  if (strcmp(name, "line_requests") == 0) return line->requests;
  if (strcmp(name, "line_last_request") == 0) return line->last_request;
  if (strcmp(name, "line_responses") == 0) return line->responses;
  if (strcmp(name, "line_last_response") == 0) return line->last_response;
  if (strcmp(name, "line_last_snoop_tag") == 0) return line->last_snoop_tag;
  if (strcmp(name, "line_writebacks") == 0) return line->writebacks;
  if (strcmp(name, "line_last_bogus") == 0) return line->last_bogus;
  if (strcmp(name, "line_go_sent") == 0) return (long long)line->go_sent;
  if (strcmp(name, "line_go_enqueued") == 0) return (long long)line->go_enqueued;
  if (strcmp(name, "line_data_sent") == 0) return line->data_sent;
  if (strcmp(name, "line_view") == 0) return line->dev_state;
  if (strcmp(name, "line_busy") == 0)
    return line->active != NULL || line->queue_head != NULL ||
           line->raw_snoops > 0 || entry_of_line(line) != NULL;
  if (strcmp(name, "line_tag") == 0) {
    entry = entry_of_line(line);
    return entry != NULL ? (long long)(entry - trackers) : -1;
  }
  if (strcmp(name, "host_last_evict_line") == 0) return (long long)last_evict_line;
  if (strcmp(name, "host_evictions") == 0) return evictions_seen;
  if (strcmp(name, "host_violations_expected") == 0) return vio_used;
  model_error("unknown model query %s", name);
  return 0;
}
