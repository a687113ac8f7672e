/* Reference model shared definitions */

#ifndef CHX_MODEL_H
#define CHX_MODEL_H

#include <stdint.h>
#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Model opcodes, mapped from the package encodings by the host driver */
enum {
  MREQ_RDSHARED = 0,
  MREQ_RDOWN = 1,
  MREQ_RDOWNNODATA = 2,
  MREQ_DIRTYEVICT = 3,
  MREQ_CLEANEVICT = 4,
  MREQ_CLEANEVICTNODATA = 5,
  MREQ_WRINV = 6
};

enum { MGO = 0, MGO_WRITEPULL = 1, MGO_WRITEPULL_DROP = 2 };

enum { MST_I = 0, MST_S = 1, MST_E = 2, MST_M = 3, MST_ERR = 4 };

enum { MSNP_DATA = 0, MSNP_INV = 1, MSNP_CUR = 2 };

enum {
  MRSP_IHITI = 0,
  MRSP_VHITV = 1,
  MRSP_IHITSE = 2,
  MRSP_SHITSE = 3,
  MRSP_SFWDM = 4,
  MRSP_IFWDM = 5,
  MRSP_VFWDV = 6
};

/* Host to device channels */
enum { CH_SNOOP = 0, CH_RSP = 1, CH_DATA = 2, CH_COUNT = 3 };

/* Directory view of one holder */
enum { DIR_I = 0, DIR_S = 1, DIR_X = 2 };

#define LINE_BYTES 64
#define MAX_PEERS 4
#define MAX_VERSIONS 512
#define MAX_ERR_GRANTS 4
#define MAX_TRACKER_TAGS 256
#define MAX_SNOOP_TAGS 64
#define FAR_FUTURE UINT64_MAX

typedef struct version {
  uint64_t mask;
  uint8_t data[LINE_BYTES];
  uint64_t start;
  uint64_t end;
  int handle;
} version_t;

struct txn;

typedef struct line {
  uint64_t addr;
  uint8_t mem[LINE_BYTES];
  int used;

  int nversions;
  version_t versions[MAX_VERSIONS];

  int dut_dir;
  int peer_dir[MAX_PEERS];
  int forwarded_since_grant;

  struct txn *active;
  struct txn *reads_after_writeback;
  struct txn *queue_head;
  struct txn *queue_tail;

  uint64_t go_enqueued;
  uint64_t go_sent;
  uint64_t scan_mark;

  uint64_t err_grant_time[MAX_ERR_GRANTS];
  int err_grant_next;

  /* Scenario controls */
  int hold_start;
  int hold_go;
  int hold_data;
  uint64_t go_release;
  int go_after_snoop;
  uint64_t data_release;
  int data_after_go;
  int force_go;
  int force_opcode;
  int force_state;
  int raw_snoops;
  int early_snoops;

  /* Device view, for the exact snoop response and data checks */
  int dev_state;
  int evicting;
  int evict_dirty;
  int evict_stale;
  int writes_open;
  int latest_unknown;
  uint64_t early_request;
  uint8_t latest[LINE_BYTES];

  /* Counters for the tests */
  int requests;
  int last_request;
  int responses;
  int last_response;
  int last_snoop_tag;
  int writebacks;
  int last_bogus;
  int data_sent;
} line_t;

typedef struct message {
  int channel;
  uint64_t ready;
  uint64_t seq;
  line_t *line;
  int opcode;
  int state;
  int tag;
  int host_tag;
  uint64_t wait_go;
  int wire_opcode;
  int after_go;
  int orphan;
  uint8_t data[LINE_BYTES];
} message_t;

/* Host transaction kinds */
enum {
  TXN_DUT_REQ = 0,
  TXN_PEER_READ = 1,
  TXN_PEER_READ_CUR = 2,
  TXN_PEER_WRITE = 3,
  TXN_PEER_DROP = 4,
  TXN_SNOOP_ONLY = 5,
  TXN_FINAL = 6,
  TXN_SNOOP_RAW = 7
};

typedef struct txn {
  int kind;
  int opcode;
  int tag;
  int peer;
  int host_tag;
  uint64_t arrived;
  int started;
  int snoops_pending;
  int snoop_opcodes[2];
  int nsnoops;
  int waiting_data;
  int blocks_line;
  int before_go;
  int no_directory;
  int conflicting;
  struct txn *next;
} txn_t;

/* Device view of a line, in the spec's snoop response table terms */
enum { VIEW_I = 0, VIEW_S = 1, VIEW_E = 2, VIEW_M = 3 };

/* Violation log kinds and channels, as in the register map */
enum {
  VIO_NO_ENTRY = 0,
  VIO_BAD_GRANT = 1,
  VIO_NO_CREDIT = 2,
  VIO_BAD_OPCODE = 3,
  VIO_GRANT_SNOOPED = 4,
  VIO_SNOOP_CONFLICT = 5,
  VIO_DIRTY_DISCARD = 6
};

/* Mem and history (chx_model_mem.c) */
line_t *line_find(uint64_t addr);
line_t *line_get(uint64_t addr);
int line_count(void);
line_t *line_at(int index);
void line_reset_all(uint64_t now);
int version_add(line_t *line, uint64_t mask, const uint8_t *data,
                uint64_t start);
void version_end(line_t *line, int handle, uint64_t end, int cancel);
int bytes_legal(line_t *line, uint64_t mask, const uint8_t *data,
                uint64_t window_start, uint64_t window_end, int *bad_byte);
void line_prune(line_t *line, uint64_t horizon);
uint64_t read_horizon(uint64_t now);
void read_window_open(uint64_t start);
void read_window_close(uint64_t start);
void mem_reset_all(void);

/* Host agent (chx_model_host.c) */
void host_reset(uint64_t now);
void host_tick(uint64_t now);
int host_idle(void);
void host_d2h_req(uint64_t now, int opcode, uint64_t addr, int tag);
void host_d2h_rsp(uint64_t now, int opcode, int snoop_tag);
void host_d2h_data(uint64_t now, int tag, int is_snoop, int bogus,
                   uint64_t mask, const uint8_t *data);
int host_peek(uint64_t now, int channel, message_t **out);
void host_pop(uint64_t now, int channel);
void host_final_begin(uint64_t now);
void host_final_check(uint64_t now);
int host_err_grant_in(line_t *line, uint64_t start, uint64_t end);
void host_add_line(uint64_t addr);
int host_pool_size(void);
void host_pool_clear(void);
int host_busy_count(void);
void host_axi_write_begin(line_t *line, uint64_t mask, const uint8_t *data);
void host_axi_write_end(line_t *line, int slverr);
int host_command(uint64_t now, const char *name, int value);
void host_peer_txn(uint64_t addr, int kind, int peer);
void host_snoop_txn(uint64_t addr, int opcode);
long long host_query(const char *name, long long which);
void violation_expect(int kind_mask, int channel, int opcode, int tag,
                      int line_valid, uint64_t line);

/* Configuration, randomness and errors (chx_model_dpi.c) */
typedef struct config {
  int peers;
  int peer_permille;
  int snoop_permille;
  int multi_snoop_permille;
  int snoops_max;
  int latency_min;
  int latency_max;
  int go_mix;
  int err_permille;
  int drop_permille;
  int discard_enable;
  int snoop_tags;
  int host_tag_bits;
  int snoop_bound;
  int writepull_bound;
  int queue_limit;
  int trace;
  int strict;
  int rdshared_grant;
  int data_latency_min;
  int data_latency_max;
} config_t;

extern config_t cfg;

uint32_t rnd(void);
uint32_t rnd_range(uint32_t low, uint32_t high);
int rnd_permille(int permille);
void model_error(const char *fmt, ...);
void model_trace(uint64_t now, const line_t *line, const char *fmt, ...);
void stat_add(const char *name, int64_t value);
void stat_record_latency(const char *name, int64_t value);
void initial_line_value(uint64_t addr, uint8_t *data);

/* Scenario controls, given through chx_model_set(name, value). Per-line
   commands take the line address as the value: hold_start, release_start
   (device requests of the line wait), hold_go, release_go, hold_data,
   release_data (grants or data of the line wait), force_go (next grant is
   go_opcode/go_state), inject_snoop (snoop_first, optional snoop_second and
   up to eight snoop_more, snoop_gap, snoop_wire, snoop_conflict,
   snoop_overtake, go_after_snoop, snoop_before_go, snoop_after_go), peer_read and
   peer_write (for peer, at the head of the line's queue with peer_ahead),
   data_after_go
   (data held until data_delay cycles after the line's next grant), orphan_go
   (value opcode << 3 | state) and orphan_data (orphan_tag), expect_violation
   (vio_kind, vio_channel, vio_opcode, vio_tag, vio_line) and the log readout
   vlog_count, vlog_info, vlog_addr_lo, vlog_addr_hi. Queries go through
   chx_model_stat with a name that starts with line_ (the line address as
   which) or host_. */

/* Entry points for the testbench (chx_model_dpi.c) */
void chx_model_init(int seed);
int chx_model_set(const char *name, int value);
void chx_model_add_line(long long addr);
void chx_model_tick(long long now);
void chx_model_reset(long long now);
void chx_model_d2h_req(long long now, int opcode, long long addr, int tag);
void chx_model_d2h_rsp(long long now, int opcode, int tag);
void chx_model_d2h_data(long long now, int tag, int is_snoop, int bogus,
                        long long mask, const svBitVecVal *data);
int chx_model_h2d_peek(long long now, int channel, int *opcode, int *state,
                       int *tag, int *host_tag, long long *addr,
                       svBitVecVal *data);
void chx_model_h2d_pop(long long now, int channel);
int chx_model_axi_write_begin(long long now, long long addr, long long mask,
                              const svBitVecVal *data);
int chx_model_axi_write_end(long long start, long long now, long long addr,
                            int handle, int slverr);
int chx_model_err_grant_seen(long long start, long long now, long long addr);
void chx_model_axi_read_begin(long long now);
int chx_model_axi_read_check(long long start, long long now, long long addr,
                             long long mask, const svBitVecVal *data,
                             int slverr);
void chx_model_peer_txn(long long addr, int kind, int peer);
void chx_model_snoop_txn(long long addr, int opcode);
void chx_model_final_begin(long long now);
int chx_model_idle(void);
void chx_model_final_check(long long now);
int chx_model_error_count(void);
const char *chx_model_next_error(void);
long long chx_model_stat(const char *name, int which);
const char *chx_model_stat_line(int index);

#ifdef __cplusplus
}
#endif

#endif
