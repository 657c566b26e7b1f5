#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "edg_regs.h"
#include "edg_trace_model.h"
#include "edg_coherent_model.h"

/* some simulators build this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

#define LINE_WORDS 16
#define MAX_ERROR_PRINTS 40
#define RNG_STREAMS 64
#define LINE_BUCKETS (1u << 16)
#define ID_COUNT 256

enum { INJECT_NONE = 0, INJECT_SLVERR = 1, INJECT_DECERR = 2, INJECT_POISON = 3, INJECT_EXOKAY = 4 };
enum { CMD_READ = 0, CMD_WRITE = 1 };

/* random numbers */

static uint64_t mix64(uint64_t x)
{
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

static uint64_t rng_state[RNG_STREAMS];

static uint32_t rng_next(int stream)
{
  uint64_t *state = &rng_state[(unsigned)stream % RNG_STREAMS];
  *state += 0x9E3779B97F4A7C15ull;
  return (uint32_t)(mix64(*state) >> 16);
}

/* model state */

typedef struct mapping {
  int valid;
  int read;
  int write;
  int coherent;
  uint32_t pool_extent;
  int64_t dead_cycle;
} mapping_t;

typedef struct snapshot {
  uint32_t data[LINE_WORDS];
  int poison;
  int resp;
  int returned;
  int log;
  int commit_resp;
  uint64_t version;
  int64_t cycle;
  struct snapshot *next;
} snapshot_t;

struct request;

typedef struct line {
  uint64_t pool;
  uint32_t data[LINE_WORDS];
  int poison;
  uint64_t version;
  int inflight;
  int inject;
  snapshot_t *snapshots;
  int snapshot_count;
  struct request **pending;
  int pending_count;
  int pending_size;
  uint64_t last_write[EDG_MAX_HOSTS];
  int64_t completed_at;
  int drain_reads;
  struct line *next;
} line_t;

typedef struct candidate {
  int status;
  uint64_t pool;
  int channel;
  uint64_t channel_line;
  mapping_t *mapping;
  line_t *line;
} candidate_t;

typedef struct request {
  uint64_t uid;
  int host;
  int tag;
  int op;
  uint64_t host_line;
  uint64_t mask;
  uint32_t data[LINE_WORDS];
  int poison;
  int candidate_count;
  candidate_t candidate[2];
  int issued;
  int completed;
  int bresp;
  int prior_resp;
  uint64_t prev_write;
  uint64_t next_write;
  int orphan;
  int64_t sent;
  uint64_t window;
  int no_access;
  int must_write;
  int64_t down;
} request_t;

typedef struct command {
  int kind;
  int id;
  line_t *line;
  int64_t ready;
  int has_data;
  int resp;
  int user;
  uint32_t data[LINE_WORDS];
  request_t *write;
  snapshot_t *snapshot;
  int log;
  int fault_resp;
  long stream_index;
  struct command *next;
} command_t;

typedef struct beat {
  int id;
  int resp;
  int user;
  uint32_t data[LINE_WORDS];
  line_t *line;
  snapshot_t *snapshot;
  request_t *write;
  int log;
  struct beat *next;
} beat_t;

typedef struct channel {
  command_t *commands;
  command_t *aw_waiting[ID_COUNT * 2];
  int aw_first, aw_count;
  beat_t *r_head, *r_tail;
  beat_t *b_head, *b_tail;
  int id_busy[ID_COUNT];
  line_t *id_line[ID_COUNT];
  int64_t hold_until;
  uint64_t read_beats, write_beats, mem_errors, poison_beats, commands_seen;
  int inflight[2], inflight_most[2];
  int64_t ar_cycle[ID_COUNT];
  int64_t aw_cycle[ID_COUNT];
  int64_t last_read_memory_cycles;
  int64_t last_write_memory_cycles;
  int64_t round_trip_sum, round_trip_count;
} channel_t;

static int num_hosts = EDG_MAX_HOSTS;
static int num_channels = EDG_MAX_CHANNELS;
static int channel_bits;
static int num_trackers;
static uint64_t seed;
static int errors;
static int trace_base;

static int mem_latency = 100;
static int mem_jitter = 0;
static int mem_stall_permille = 0;
static int mem_gap_permille = 0;

static line_t *line_table[LINE_BUCKETS];
static mapping_t *extent_map[EDG_MAX_HOSTS][EDG_EXTENTS];
static mapping_t *extent_next[EDG_MAX_HOSTS];
static int extent_pending_index = -1;
static int extent_pending_owners;
static int extent_pending_cmd;
static request_t *tag_table[EDG_MAX_HOSTS][EDG_TAGS];
static channel_t channels[EDG_MAX_CHANNELS];

static uint64_t next_uid = 1;
static uint64_t *write_version;
static size_t write_version_size;

#define GAP_BINS 16
static uint64_t same_line_gap[GAP_BINS];

static uint64_t host_requests[EDG_MAX_HOSTS];
static uint64_t host_responses[EDG_MAX_HOSTS];
static uint64_t host_errors[EDG_MAX_HOSTS];
static uint64_t load_class_count[EDG_MAX_HOSTS][4];

/* recent W beats, checked again when a release is known to have completed */
#define RECENT_WRITES 1024
typedef struct {
  int64_t cycle;
  const mapping_t *mapping;
  int host;
  int tag;
} recent_write_t;
static recent_write_t recent_writes[RECENT_WRITES];
static unsigned recent_write_next;

/* pool extents whose commands are left out of the second-class in-flight count */
static unsigned char first_class_extent[EDG_EXTENTS];

static double share_weight[EDG_MAX_HOSTS];
static double share_ceiling[EDG_MAX_HOSTS];
static double share_result[EDG_MAX_HOSTS];

static void fail_list(int64_t cycle, const char *format, va_list args)
{
  errors++;
  if (errors > MAX_ERROR_PRINTS) return;
  printf("MODEL ERROR at cycle %lld: ", (long long)cycle);
  vprintf(format, args);
  printf("\n");
  fflush(stdout);
}

static void fail(int64_t cycle, const char *format, ...)
{
  va_list args;
  va_start(args, format);
  fail_list(cycle, format, args);
  va_end(args);
}

void model_fail(int64_t cycle, const char *format, ...)
{
  va_list args;
  va_start(args, format);
  fail_list(cycle, format, args);
  va_end(args);
}

static void *checked_alloc(size_t size)
{
  void *pointer = calloc(1, size);
  if (!pointer) {
    fprintf(stderr, "model: out of memory\n");
    exit(2);
  }
  return pointer;
}

/* header values for the testbench */

typedef struct {
  const char *name;
  uint32_t value;
} header_value_t;

#define H(x) {#x, (uint32_t)(x)}
static const header_value_t header_values[] = {
  H(EDG_ID_VALUE), H(EDG_MAX_OUTSTANDING), H(EDG_RSP_CREDIT_MAX), H(EDG_READ_SHARE), H(EDG_WRITE_SHARE),
  H(EDG_OP_RD), H(EDG_OP_WR), H(EDG_OP_WRM), H(EDG_OP_RDS), H(EDG_OP_RDO), H(EDG_OP_WB), H(EDG_OP_EVC),
  H(EDG_OP_SNP_ACK), H(EDG_OP_SNP_DATA_ACK),
  H(EDG_RSP_DATA), H(EDG_RSP_CMP), H(EDG_RSP_ERR), H(EDG_RSP_SNP_INV), H(EDG_RSP_SNP_DATA),
  H(EDG_ERR_NONE), H(EDG_ERR_UNMAPPED), H(EDG_ERR_NO_RIGHT), H(EDG_ERR_TRACE), H(EDG_ERR_SLVERR), H(EDG_ERR_DECERR),
  H(EDG_ERR_NOT_COHERENT), H(EDG_FREG_LOOKUPS), H(EDG_FREG_HITS), H(EDG_FREG_VICTIMS), H(EDG_FREG_EVICTIONS),
  H(EDG_FREG_SNOOPS), H(EDG_FREG_OWNER_TRANSFERS), H(EDG_FREG_POISONED_LINES),
  H(EDG_FATAL_NONE), H(EDG_FATAL_CREDIT), H(EDG_FATAL_OPCODE), H(EDG_FATAL_TAG_BUSY), H(EDG_FATAL_OUTSTANDING),
  H(EDG_FATAL_RSP_CREDIT), H(EDG_FATAL_LINK_DOWN), H(EDG_FATAL_RSP_TIMEOUT),
  H(EDG_EXT_CMD_ADD), H(EDG_EXT_CMD_RELEASE),
  H(EDG_EXT_STATUS_OK), H(EDG_EXT_STATUS_BUSY_MAP), H(EDG_EXT_STATUS_TRACE), H(EDG_EXT_STATUS_NOT_VALID),
  H(EDG_EXT_STATUS_NO_OWNER), H(EDG_EXT_STATUS_NOT_READY), H(EDG_EXT_STATUS_COHERENT_BUSY),
  H(EDG_EXTENT_INDEX_SHIFT), H(EDG_EXTENT_OFFSET_MASK), H(EDG_MAP_CLEAR_CYCLES), H(EDG_RATE_ONE_LINE), H(EDG_READ_LATENCY_CYCLES),
  H(EDG_AXI_LEN_SINGLE), H(EDG_AXI_SIZE_LINE), H(EDG_AXI_BURST_INCR),
  H(EDG_AXI_RESP_OKAY), H(EDG_AXI_RESP_EXOKAY), H(EDG_AXI_RESP_SLVERR), H(EDG_AXI_RESP_DECERR),
  H(EDG_STATUS_RESET), H(EDG_IRQ_STATUS_RESET), H(EDG_IRQ_ENABLE_RESET), H(EDG_TRACE_BASE_RESET),
  H(EDG_EXT_OWNERS_RESET), H(EDG_EXT_ENTRY_RESET), H(EDG_EXT_STATUS_RESET), H(EDG_HOST_MIN_RATE_RESET),
  H(EDG_HOST_STATUS_RESET), H(EDG_HOST_ERR_LOG_RESET), H(EDG_COUNTER_RESET), H(EDG_TIME_BITS),
  H(EDG_REG_ID), H(EDG_REG_BUILD), H(EDG_REG_COMMIT), H(EDG_REG_STATUS), H(EDG_REG_IRQ_STATUS),
  H(EDG_REG_IRQ_ENABLE), H(EDG_REG_INFLIGHT_LIMIT), H(EDG_REG_RSP_TIMEOUT), H(EDG_REG_TRACE_BASE),
  H(EDG_REG_TIME_LO), H(EDG_REG_TIME_HI), H(EDG_REG_EXT_OWNERS), H(EDG_REG_EXT_ENTRY), H(EDG_REG_EXT_CMD),
  H(EDG_REG_EXT_STATUS),
  H(EDG_HREG_CTRL), H(EDG_HREG_WEIGHT), H(EDG_HREG_MAX_RATE), H(EDG_HREG_MAX_DEPTH), H(EDG_HREG_MIN_DEPTH),
  H(EDG_HREG_TRACKER), H(EDG_HREG_CREDITS), H(EDG_HREG_STATUS), H(EDG_HREG_MIN_RATE), H(EDG_HREG_ERR_LOG),
  H(EDG_HREG_REQ_COUNT), H(EDG_HREG_RSP_COUNT), H(EDG_HREG_ERR_COUNT),
  H(EDG_CREG_GRANTS), H(EDG_CREG_READS), H(EDG_CREG_WRITES), H(EDG_CREG_MEM_ERRORS), H(EDG_CREG_POISON),
  H(EDG_COMMIT_APPLY_MASK),
  H(EDG_STATUS_INIT_DONE_MASK), H(EDG_STATUS_INIT_DONE_SHIFT), H(EDG_STATUS_EXT_BUSY_MASK),
  H(EDG_STATUS_EXT_BUSY_SHIFT), H(EDG_STATUS_FATAL_HOSTS_MASK), H(EDG_STATUS_FATAL_HOSTS_SHIFT),
  H(EDG_IRQ_EXTENT_DONE), H(EDG_IRQ_HOST_FATAL), H(EDG_IRQ_INIT_DONE), H(EDG_IRQ_MEM_ERROR), H(EDG_IRQ_ALL),
  H(EDG_RSP_TIMEOUT_RESET),
  H(EDG_EXT_OWNERS_SET_MASK), H(EDG_EXT_OWNERS_SET_SHIFT),
  H(EDG_EXT_ENTRY_INDEX_MASK), H(EDG_EXT_ENTRY_INDEX_SHIFT), H(EDG_EXT_ENTRY_POOL_EXTENT_MASK),
  H(EDG_EXT_ENTRY_POOL_EXTENT_SHIFT), H(EDG_EXT_ENTRY_READ_MASK), H(EDG_EXT_ENTRY_READ_SHIFT),
  H(EDG_EXT_ENTRY_WRITE_MASK), H(EDG_EXT_ENTRY_WRITE_SHIFT), H(EDG_EXT_ENTRY_COHERENT_MASK),
  H(EDG_EXT_ENTRY_COHERENT_SHIFT),
  H(EDG_EXT_CMD_OP_MASK), H(EDG_EXT_CMD_OP_SHIFT),
  H(EDG_EXT_STATUS_BUSY_MASK), H(EDG_EXT_STATUS_BUSY_SHIFT), H(EDG_EXT_STATUS_DONE_MASK),
  H(EDG_EXT_STATUS_DONE_SHIFT), H(EDG_EXT_STATUS_CODE_MASK), H(EDG_EXT_STATUS_CODE_SHIFT),
  H(EDG_HOST_CTRL_RESTART_MASK), H(EDG_HOST_CTRL_RESTART_SHIFT),
  H(EDG_HOST_WEIGHT_MASK), H(EDG_HOST_WEIGHT_SHIFT), H(EDG_HOST_WEIGHT_RESET),
  H(EDG_HOST_MAX_RATE_MASK), H(EDG_HOST_MAX_RATE_SHIFT), H(EDG_HOST_MAX_RATE_RESET),
  H(EDG_HOST_MAX_DEPTH_MASK), H(EDG_HOST_MAX_DEPTH_SHIFT), H(EDG_HOST_MAX_DEPTH_RESET),
  H(EDG_HOST_MIN_DEPTH_MASK), H(EDG_HOST_MIN_DEPTH_SHIFT), H(EDG_HOST_MIN_DEPTH_RESET),
  H(EDG_HOST_TRACKER_RESERVE_MASK), H(EDG_HOST_TRACKER_RESERVE_SHIFT),
  H(EDG_HOST_TRACKER_CAP_MASK), H(EDG_HOST_TRACKER_CAP_SHIFT),
  H(EDG_HOST_CREDITS_READ_MASK), H(EDG_HOST_CREDITS_READ_SHIFT), H(EDG_HOST_CREDITS_WRITE_MASK),
  H(EDG_HOST_CREDITS_WRITE_SHIFT), H(EDG_HOST_CREDITS_MIN), H(EDG_HOST_CREDITS_MAX), H(EDG_HOST_CREDITS_RESET),
  H(EDG_HOST_STATUS_FATAL_MASK), H(EDG_HOST_STATUS_FATAL_SHIFT), H(EDG_HOST_STATUS_ACTIVE_MASK),
  H(EDG_HOST_STATUS_ACTIVE_SHIFT), H(EDG_HOST_STATUS_CAUSE_MASK), H(EDG_HOST_STATUS_CAUSE_SHIFT),
  H(EDG_HOST_STATUS_OUTSTANDING_MASK), H(EDG_HOST_STATUS_OUTSTANDING_SHIFT),
  H(EDG_HOST_MIN_RATE_MASK), H(EDG_HOST_MIN_RATE_SHIFT),
  H(EDG_HOST_ERR_LOG_VALID_MASK), H(EDG_HOST_ERR_LOG_VALID_SHIFT), H(EDG_HOST_ERR_LOG_CODE_MASK),
  H(EDG_HOST_ERR_LOG_CODE_SHIFT), H(EDG_HOST_ERR_LOG_TAG_MASK), H(EDG_HOST_ERR_LOG_TAG_SHIFT),
  H(EDG_TRACE_BASE_EXTENT_MASK), H(EDG_RSP_TIMEOUT_CYCLES_MASK), H(EDG_INFLIGHT_LIMIT_MASK),
  H(EDG_TIME_LO_MASK), H(EDG_TIME_HI_MASK),
  H(EDG_REG_TRACE_CTRL), H(EDG_REG_TRACE_STATUS), H(EDG_REG_TRACE_HOST_MASK), H(EDG_REG_TRACE_RANGE_BASE_LO),
  H(EDG_REG_TRACE_RANGE_BASE_HI), H(EDG_REG_TRACE_RANGE_LIMIT_LO), H(EDG_REG_TRACE_RANGE_LIMIT_HI),
  H(EDG_REG_TRACE_WINDOW_START_LO), H(EDG_REG_TRACE_WINDOW_START_HI), H(EDG_REG_TRACE_WINDOW_END_LO),
  H(EDG_REG_TRACE_WINDOW_END_HI), H(EDG_REG_TRACE_RECORD_LIMIT), H(EDG_REG_TRACE_URGENT), H(EDG_REG_LOG_WEIGHT),
  H(EDG_REG_LOG_RESERVE), H(EDG_REG_REPLAY_CTRL), H(EDG_REG_REPLAY_STATUS), H(EDG_REG_REPLAY_TIMEOUT),
  H(EDG_REG_REPLAY_DIV0), H(EDG_REG_REPLAY_DIV1), H(EDG_REG_REPLAY_DIV2), H(EDG_REG_REPLAY_DIV3),
  H(EDG_CREG_TRACE_RECORDS), H(EDG_CREG_TRACE_DROPPED), H(EDG_CREG_REPLAY_LENGTH), H(EDG_CREG_TRACE_SPILLED),
  H(EDG_BUILD_RECORDS16_SHIFT), H(EDG_BUILD_RECORDS16_MASK), H(EDG_IRQ_TRACE_STOPPED_BIT),
  H(EDG_IRQ_REPLAY_DIVERGED_BIT), H(EDG_IRQ_REPLAY_DONE_BIT), H(EDG_IRQ_TRACE_STOPPED), H(EDG_IRQ_REPLAY_DIVERGED),
  H(EDG_IRQ_REPLAY_DONE), H(EDG_TRACE_BASE_EXTENT_SHIFT), H(EDG_TRACE_CTRL_ARM_SHIFT), H(EDG_TRACE_CTRL_ARM_MASK),
  H(EDG_TRACE_CTRL_STOP_SHIFT), H(EDG_TRACE_CTRL_STOP_MASK), H(EDG_TRACE_CTRL_BEST_EFFORT_SHIFT),
  H(EDG_TRACE_CTRL_BEST_EFFORT_MASK), H(EDG_TRACE_CTRL_HOST_TRIGGER_SHIFT), H(EDG_TRACE_CTRL_HOST_TRIGGER_MASK),
  H(EDG_TRACE_CTRL_RANGE_TRIGGER_SHIFT), H(EDG_TRACE_CTRL_RANGE_TRIGGER_MASK),
  H(EDG_TRACE_CTRL_WINDOW_TRIGGER_SHIFT), H(EDG_TRACE_CTRL_WINDOW_TRIGGER_MASK), H(EDG_TRACE_CTRL_RESET),
  H(EDG_TRACE_STATUS_ARMED_SHIFT), H(EDG_TRACE_STATUS_ARMED_MASK), H(EDG_TRACE_STATUS_CAPTURING_SHIFT),
  H(EDG_TRACE_STATUS_CAPTURING_MASK), H(EDG_TRACE_STATUS_STOPPED_SHIFT), H(EDG_TRACE_STATUS_STOPPED_MASK),
  H(EDG_TRACE_STATUS_REFUSED_SHIFT), H(EDG_TRACE_STATUS_REFUSED_MASK), H(EDG_TRACE_STATUS_STOP_CAUSE_SHIFT),
  H(EDG_TRACE_STATUS_STOP_CAUSE_MASK), H(EDG_TRACE_STATUS_LOST_SHIFT), H(EDG_TRACE_STATUS_LOST_MASK),
  H(EDG_TRACE_STATUS_RESET), H(EDG_TRACE_HOST_MASK_HOSTS_SHIFT), H(EDG_TRACE_HOST_MASK_HOSTS_MASK),
  H(EDG_TRACE_HOST_MASK_RESET), H(EDG_TRACE_RANGE_LO_SHIFT), H(EDG_TRACE_RANGE_LO_MASK), H(EDG_TRACE_RANGE_HI_SHIFT),
  H(EDG_TRACE_RANGE_HI_MASK), H(EDG_TRACE_RANGE_RESET), H(EDG_TRACE_WINDOW_LO_SHIFT), H(EDG_TRACE_WINDOW_LO_MASK),
  H(EDG_TRACE_WINDOW_HI_SHIFT), H(EDG_TRACE_WINDOW_HI_MASK), H(EDG_TRACE_WINDOW_RESET),
  H(EDG_TRACE_RECORD_LIMIT_SHIFT), H(EDG_TRACE_RECORD_LIMIT_MASK), H(EDG_TRACE_RECORD_LIMIT_RESET),
  H(EDG_TRACE_URGENT_LINES_SHIFT), H(EDG_TRACE_URGENT_LINES_MASK), H(EDG_LOG_WEIGHT_SHIFT), H(EDG_LOG_WEIGHT_MASK),
  H(EDG_LOG_WEIGHT_RESET), H(EDG_LOG_RESERVE_SHIFT), H(EDG_LOG_RESERVE_MASK), H(EDG_REPLAY_CTRL_START_SHIFT),
  H(EDG_REPLAY_CTRL_START_MASK), H(EDG_REPLAY_CTRL_ABORT_SHIFT), H(EDG_REPLAY_CTRL_ABORT_MASK),
  H(EDG_REPLAY_STATUS_ACTIVE_SHIFT), H(EDG_REPLAY_STATUS_ACTIVE_MASK), H(EDG_REPLAY_STATUS_DIVERGED_SHIFT),
  H(EDG_REPLAY_STATUS_DIVERGED_MASK), H(EDG_REPLAY_STATUS_DONE_SHIFT), H(EDG_REPLAY_STATUS_DONE_MASK),
  H(EDG_REPLAY_STATUS_REFUSED_SHIFT), H(EDG_REPLAY_STATUS_REFUSED_MASK), H(EDG_REPLAY_STATUS_RESET),
  H(EDG_REPLAY_TIMEOUT_CYCLES_SHIFT), H(EDG_REPLAY_TIMEOUT_CYCLES_MASK), H(EDG_REPLAY_TIMEOUT_RESET),
  H(EDG_REPLAY_DIV_WORDS), H(EDG_REPLAY_DIV_RESET), H(EDG_TRACE_COUNTER_MAX), H(EDG_TRACE_COUNTER_RESET),
  H(EDG_REPLAY_LENGTH_SHIFT), H(EDG_REPLAY_LENGTH_MASK), H(EDG_REPLAY_LENGTH_RESET), H(EDG_RECORD_BITS),
  H(EDG_RECORD_WORDS), H(EDG_RECORDS_PER_LINE), H(EDG_RECORD_TYPE_SHIFT), H(EDG_RECORD_TYPE_BITS),
  H(EDG_RECORD_CAUSE_SHIFT), H(EDG_RECORD_CAUSE_BITS), H(EDG_RECORD_HOST_SHIFT), H(EDG_RECORD_HOST_BITS),
  H(EDG_RECORD_OPCODE_SHIFT), H(EDG_RECORD_OPCODE_BITS), H(EDG_RECORD_TAG_SHIFT), H(EDG_RECORD_TAG_BITS),
  H(EDG_RECORD_LINE_SHIFT), H(EDG_RECORD_LINE_BITS), H(EDG_RECORD_LOST_SHIFT), H(EDG_RECORD_LOST_BITS),
  H(EDG_RECORD_SEQ_SHIFT), H(EDG_RECORD_SEQ_BITS), H(EDG_RECORD_TIME_SHIFT), H(EDG_RECORD_TIME_BITS),
  H(EDG_RECORD_PAD), H(EDG_RECORD_COMMIT), H(EDG_RECORD_GAP), H(EDG_RECORD_START), H(EDG_RECORD_STOP),
  H(EDG_RECORD_DIVERGE), H(EDG_TRIGGER_NONE), H(EDG_TRIGGER_HOST), H(EDG_TRIGGER_RANGE), H(EDG_TRIGGER_WINDOW),
  H(EDG_TRIGGER_IMMEDIATE), H(EDG_STOP_NONE), H(EDG_STOP_WINDOW), H(EDG_STOP_LIMIT), H(EDG_STOP_COMMAND),
  H(EDG_STOP_REGION), H(EDG_DIVERGE_TYPE_SHIFT), H(EDG_DIVERGE_TYPE_BITS), H(EDG_DIVERGE_CAUSE_SHIFT),
  H(EDG_DIVERGE_CAUSE_BITS), H(EDG_DIVERGE_CHANNEL_SHIFT), H(EDG_DIVERGE_CHANNEL_BITS), H(EDG_DIVERGE_HOST_SHIFT),
  H(EDG_DIVERGE_HOST_BITS), H(EDG_DIVERGE_EXPECTED_OPCODE_SHIFT), H(EDG_DIVERGE_EXPECTED_OPCODE_BITS),
  H(EDG_DIVERGE_OBSERVED_OPCODE_SHIFT), H(EDG_DIVERGE_OBSERVED_OPCODE_BITS), H(EDG_DIVERGE_OBSERVED_VALID_SHIFT),
  H(EDG_DIVERGE_OBSERVED_VALID_BITS), H(EDG_DIVERGE_SEQ_SHIFT), H(EDG_DIVERGE_SEQ_BITS),
  H(EDG_DIVERGE_EXPECTED_LINE_SHIFT), H(EDG_DIVERGE_EXPECTED_LINE_BITS), H(EDG_DIVERGE_OBSERVED_LINE_SHIFT),
  H(EDG_DIVERGE_OBSERVED_LINE_BITS), H(EDG_DIVERGE_MISMATCH), H(EDG_DIVERGE_TIMEOUT), H(EDG_DIVERGE_GAP),
  H(EDG_DIVERGE_HOST), H(EDG_DIVERGE_LOG_ERROR),
  H(EDG_TRACE_STATUS_DAMAGED_SHIFT), H(EDG_TRACE_STATUS_DAMAGED_MASK), H(EDG_CREG_TRACE_DAMAGED_LO),
  H(EDG_CREG_TRACE_DAMAGED_HI), H(EDG_TRACE_DAMAGED_LO_SHIFT), H(EDG_TRACE_DAMAGED_LO_MASK),
  H(EDG_TRACE_DAMAGED_HI_SHIFT), H(EDG_TRACE_DAMAGED_HI_MASK), H(EDG_TRACE_DAMAGED_VALID_SHIFT),
  H(EDG_TRACE_DAMAGED_VALID_MASK), H(EDG_TRACE_DAMAGED_RESET), H(EDG_REG_EVICT_RESERVE),
};
#undef H

int edg_header(const char *name)
{
  for (size_t i = 0; i < sizeof(header_values) / sizeof(header_values[0]); i++)
    if (strcmp(header_values[i].name, name) == 0) return (int)header_values[i].value;
  fail(-1, "register header has no value named %s", name);
  return 0;
}

int edg_host_reg(int host, int offset) { return (int)EDG_HOST_REG(host, offset); }
int edg_filter_reg(int channel, int offset) { return (int)EDG_FILTER_REG(channel, offset); }
int edg_channel_reg(int channel, int offset) { return (int)EDG_CHANNEL_REG(channel, offset); }
int edg_host_min_rate_reg(int host, int channel) { return (int)EDG_HOST_REG(host, EDG_HREG_MIN_RATE_CHANNEL(channel)); }

int edg_build_value(int hosts, int channel_count, int trackers, int records)
{
  return (int)EDG_BUILD_VALUE(hosts, channel_count, trackers, records);
}

int edg_tracker_reset(int trackers, int hosts) { return (int)EDG_HOST_TRACKER_RESET(trackers, hosts); }

int edg_inflight_limit_reset(int trackers) { return (int)EDG_INFLIGHT_LIMIT_RESET(trackers); }

/* random numbers for the testbench */

int edg_rand32(int stream) { return (int)rng_next(stream); }

int edg_rand_below(int stream, int limit)
{
  if (limit <= 0) return 0;
  return (int)(rng_next(stream) % (uint32_t)limit);
}

void edg_rand_line(int stream, uint32_t *data)
{
  for (int i = 0; i < LINE_WORDS; i++) data[i] = rng_next(stream);
}

/* addresses */

static uint64_t low_mask(int bits) { return bits ? ((1ull << bits) - 1) : 0; }

static int channel_of(uint64_t pool)
{
  uint64_t mask = low_mask(channel_bits);
  return (int)((pool ^ (pool >> EDG_HASH_LOW_SHIFT) ^ (pool >> EDG_HASH_HIGH_SHIFT)) & mask);
}

static uint64_t channel_line_of(uint64_t pool) { return pool >> channel_bits; }

static uint64_t pool_of(int channel, uint64_t channel_line)
{
  uint64_t mask = low_mask(channel_bits);
  uint64_t low = ((uint64_t)channel ^ (channel_line >> (EDG_HASH_LOW_SHIFT - channel_bits)) ^
                  (channel_line >> (EDG_HASH_HIGH_SHIFT - channel_bits))) & mask;
  return (channel_line << channel_bits) | low;
}

int edg_channel_of(int64_t pool) { return channel_of((uint64_t)pool); }

/* for the capture model */

int model_hosts(void) { return num_hosts; }
int model_channels(void) { return num_channels; }
int model_channel_bits(void) { return channel_bits; }
uint64_t model_pool_of(int channel, uint64_t channel_line) { return pool_of(channel, channel_line); }

/* the trace region starts at channel line TRACE_BASE << (24 - k) of every channel */
uint64_t model_log_first_line(void)
{
  return (uint64_t)trace_base << (EDG_EXTENT_INDEX_SHIFT - (unsigned)channel_bits);
}

static int log_line(uint64_t channel_line) { return trace_base != 0 && channel_line >= model_log_first_line(); }

/* memory lines */

static line_t *line_get(uint64_t pool)
{
  uint32_t bucket = (uint32_t)(mix64(pool) & (LINE_BUCKETS - 1));
  for (line_t *line = line_table[bucket]; line; line = line->next)
    if (line->pool == pool) return line;
  line_t *line = (line_t *)checked_alloc(sizeof(line_t));
  line->pool = pool;
  for (int i = 0; i < LINE_WORDS; i++) line->data[i] = (uint32_t)mix64(seed ^ mix64(pool * 64 + (uint64_t)i));
  line->next = line_table[bucket];
  line_table[bucket] = line;
  return line;
}

void model_line_read(uint64_t pool, uint32_t *data, int *poison)
{
  line_t *line = line_get(pool);
  memcpy(data, line->data, sizeof(line->data));
  *poison = line->poison;
}

static void pending_add(line_t *line, request_t *request)
{
  for (int i = 0; i < line->pending_count; i++)
    if (line->pending[i] == request) return;
  if (line->pending_count == line->pending_size) {
    line->pending_size = line->pending_size ? 2 * line->pending_size : 8;
    line->pending = (request_t **)realloc(line->pending, sizeof(request_t *) * (size_t)line->pending_size);
    if (!line->pending) exit(2);
  }
  line->pending[line->pending_count++] = request;
}

static void pending_remove(line_t *line, request_t *request)
{
  for (int i = 0; i < line->pending_count; i++)
    if (line->pending[i] == request) {
      line->pending[i] = line->pending[--line->pending_count];
      return;
    }
}

static void record_version(uint64_t uid, uint64_t version)
{
  if (uid >= write_version_size) {
    size_t size = write_version_size ? write_version_size : 65536;
    while (size <= uid) size *= 2;
    write_version = (uint64_t *)realloc(write_version, size * sizeof(uint64_t));
    if (!write_version) exit(2);
    memset(write_version + write_version_size, 0, (size - write_version_size) * sizeof(uint64_t));
    write_version_size = size;
  }
  write_version[uid] = version;
}

static uint64_t version_of(uint64_t uid) { return uid < write_version_size ? write_version[uid] : 0; }

/* set-up */

void edg_model_init(int run_seed, int hosts, int channel_count, int trackers)
{
  seed = mix64((uint64_t)(uint32_t)run_seed);
  for (int i = 0; i < RNG_STREAMS; i++) rng_state[i] = mix64(seed + 0x1000u * (uint64_t)(i + 1));
  num_hosts = hosts;
  num_channels = channel_count;
  num_trackers = trackers;
  channel_bits = 0;
  while ((1 << channel_bits) < channel_count) channel_bits++;
  if ((1 << channel_bits) != channel_count || hosts > (int)EDG_MAX_HOSTS || channel_count > (int)EDG_MAX_CHANNELS)
    fail(0, "unsupported build: %d hosts, %d channels", hosts, channel_count);
  if (hosts == (int)EDG_LARGE_HOSTS) edg_model_coherent_build((int)EDG_LARGE_FILTER_SETS, (int)EDG_LARGE_FILTER_WAYS);
  else edg_model_coherent_build((int)EDG_SMALL_FILTER_SETS, (int)EDG_SMALL_FILTER_WAYS);
  coherent_reset();
}

void edg_mem_config(int latency, int jitter, int stall_permille, int gap_permille)
{
  mem_latency = latency;
  mem_jitter = jitter;
  mem_stall_permille = stall_permille;
  mem_gap_permille = gap_permille;
}

void edg_mem_hold(int channel, int64_t until) { channels[channel].hold_until = until; }

void edg_mem_inject(int64_t pool, int kind) { line_get((uint64_t)pool)->inject = kind; }

/* answers for one chosen command each, matched by channel, address and kind, then spent */

enum { FAULT_DATA_KEEP = 0, FAULT_DATA_ZERO = 1, FAULT_DATA_START = 2 };
#define FAULTS 16

typedef struct {
  int armed;
  int channel;
  uint64_t channel_line;
  int write;
  int resp;
  int poison;
  int data_mode;
} fault_t;

static fault_t faults[FAULTS];

void edg_mem_fault(int channel, int64_t address, int write, int resp, int poison, int data_mode)
{
  if (write && (poison || data_mode != FAULT_DATA_KEEP)) {
    fail(-1, "a write can only be answered with another BRESP, not poison or other data");
    return;
  }
  for (int i = 0; i < FAULTS; i++) {
    fault_t *fault = &faults[i];
    if (fault->armed) continue;
    fault->armed = 1;
    fault->channel = channel;
    fault->channel_line = (uint64_t)address >> EDG_LINE_SHIFT;
    fault->write = write != 0;
    fault->resp = resp;
    fault->poison = poison != 0;
    fault->data_mode = data_mode;
    return;
  }
  fail(-1, "more than %d memory faults armed at once", FAULTS);
}

int edg_mem_faults_pending(void)
{
  int count = 0;
  for (int i = 0; i < FAULTS; i++) count += faults[i].armed;
  return count;
}

static fault_t *fault_find(int channel, uint64_t channel_line, int write)
{
  for (int i = 0; i < FAULTS; i++) {
    fault_t *fault = &faults[i];
    if (fault->armed && fault->channel == channel && fault->channel_line == channel_line && fault->write == write)
      return fault;
  }
  return NULL;
}

/* a read of the line would still meet an armed fault that makes it a failed beat */
int model_fault_fails_read(int channel, uint64_t channel_line)
{
  const fault_t *fault = fault_find(channel, channel_line, 0);
  return fault && (fault->resp == (int)EDG_AXI_RESP_SLVERR || fault->resp == (int)EDG_AXI_RESP_DECERR || fault->poison);
}

static void field_put(uint32_t *words, unsigned shift, unsigned bits, uint64_t value)
{
  for (unsigned b = 0; b < bits; b++) {
    unsigned at = shift + b;
    uint32_t bit = 1u << (at % 32);
    if (value >> b & 1) words[at / 32] |= bit;
    else words[at / 32] &= ~bit;
  }
}

/* four well-formed start records, which a decoder would skip */
static void start_record_line(uint32_t *data)
{
  memset(data, 0, LINE_WORDS * sizeof(uint32_t));
  for (unsigned i = 0; i < EDG_RECORDS_PER_LINE; i++) {
    uint32_t *record = data + i * EDG_RECORD_WORDS;
    field_put(record, EDG_RECORD_TYPE_SHIFT, EDG_RECORD_TYPE_BITS, EDG_RECORD_START);
    field_put(record, EDG_RECORD_CAUSE_SHIFT, EDG_RECORD_CAUSE_BITS, EDG_TRIGGER_IMMEDIATE);
    field_put(record, EDG_RECORD_SEQ_SHIFT, EDG_RECORD_SEQ_BITS, 0x5A0 + i);
    field_put(record, EDG_RECORD_TIME_SHIFT, EDG_RECORD_TIME_BITS, 0x3C0000 + 17 * i);
  }
}

int edg_model_errors(void) { return errors; }


/* extents */

/* requests at the port up to this many cycles after the access phase of the EXT_CMD write see the old map */
#define EXT_OLD_MAP_CYCLES 3

/*
 * Cycles by which the map lookup of a request may follow the port: I1 comes a cycle after the port, and the
 * lookup skid holds a request while a map write takes the lookup slot. The bound is loose on purpose, which only
 * narrows the drain check of a coherent release.
 */
#define EXT_LOOKUP_SLACK 8

typedef struct reverse_entry {
  int coherent;
  int index;
} reverse_entry_t;

typedef struct drained_write {
  int64_t sent;
  int64_t done;
} drained_write_t;

enum { DRAIN_FIRST_END = 0, DRAIN_FIRST_WAITS = 1, DRAIN_SECOND_WAITS = 2, DRAIN_FIGURES = 3 };

static reverse_entry_t reverse_map[EDG_EXTENTS];

int coherent_pool_is_coherent(uint64_t pool) { return reverse_map[(pool >> EDG_EXTENT_INDEX_SHIFT) & EDG_EXTENT_INDEX_MASK].coherent; }
static int extent_pending_coherent;
static uint32_t extent_pending_pool;
static int64_t extent_old_until = INT64_MAX;
static int64_t extent_new_from = INT64_MAX;
static drained_write_t *drained_writes;
static size_t drained_count, drained_size;
static int64_t drain_last[DRAIN_FIGURES] = {-1, 0, 0};

/* what each owner saw of the entry in the window of a recent coherent release */
#define WINDOW_RECORDS 8

typedef struct window_record {
  uint64_t serial;
  int64_t first_gone[EDG_MAX_HOSTS];
  int64_t last_valid[EDG_MAX_HOSTS];
} window_record_t;

static window_record_t window_records[WINDOW_RECORDS];
static uint64_t extent_serial;

int op_reads(int op) { return op == (int)EDG_OP_RD || op == (int)EDG_OP_RDS || op == (int)EDG_OP_RDO; }
int op_writes(int op) { return op == (int)EDG_OP_WR || op == (int)EDG_OP_WRM || op == (int)EDG_OP_WB; }
static int op_coherent_only(int op) { return op >= (int)EDG_OP_RDS && op <= (int)EDG_OP_EVC; }

/* the checks of Address decode in their order, a releasing entry passing WB and EVC */
static int decode(int host, uint64_t host_line, int op, mapping_t *mapping, candidate_t *candidate)
{
  memset(candidate, 0, sizeof(*candidate));
  candidate->mapping = mapping;
  int releasing = mapping && !mapping->valid && mapping->coherent && (op == (int)EDG_OP_WB || op == (int)EDG_OP_EVC);
  if (!mapping || (!mapping->valid && !releasing)) return candidate->status = EDG_ERR_UNMAPPED;
  if (op_coherent_only(op) && !mapping->coherent) return candidate->status = EDG_ERR_NOT_COHERENT;
  int needs_read = op == (int)EDG_OP_RD || op == (int)EDG_OP_RDS || op == (int)EDG_OP_EVC || op == (int)EDG_OP_RDO;
  int needs_write = op_writes(op) || op == (int)EDG_OP_RDO;
  if ((needs_read && !mapping->read) || (needs_write && !mapping->write)) return candidate->status = EDG_ERR_NO_RIGHT;
  if (trace_base != 0 && (int)mapping->pool_extent >= trace_base) return candidate->status = EDG_ERR_TRACE;
  candidate->pool = ((uint64_t)mapping->pool_extent << EDG_EXTENT_INDEX_SHIFT) | (host_line & EDG_EXTENT_OFFSET_MASK);
  candidate->channel = channel_of(candidate->pool);
  candidate->channel_line = channel_line_of(candidate->pool);
  candidate->line = line_get(candidate->pool);
  (void)host;
  return candidate->status = EDG_ERR_NONE;
}

static mapping_t *mapping_new(int valid, int read, int write, int coherent, uint32_t pool_extent)
{
  mapping_t *mapping = (mapping_t *)checked_alloc(sizeof(mapping_t));
  mapping->valid = valid;
  mapping->read = read;
  mapping->write = write;
  mapping->coherent = coherent;
  mapping->pool_extent = pool_extent;
  mapping->dead_cycle = -1;
  return mapping;
}

static int coherent_release_pending(void)
{
  return extent_pending_index >= 0 && extent_pending_cmd == EDG_EXT_CMD_RELEASE && extent_pending_coherent;
}

/*
 * The status the extent command must report, with the change held until edg_model_ext_end. A coherent add claims
 * its pool extent in the reverse map, and any add of a claimed pool extent is refused. A release is coherent when
 * the entries it names are: they stay in the releasing state, which passes no RD, WR or WRM, until it completes.
 */
int edg_model_ext_begin_coherent(int cmd, int owners, int index, int pool_extent, int read, int write, int coherent,
                                 int init_done, int64_t cycle)
{
  int host_mask = (1 << num_hosts) - 1;
  int releasing = 0;
  uint32_t released_pool = 0;
  owners &= host_mask;
  index &= (int)EDG_EXTENT_INDEX_MASK;
  pool_extent &= (int)EDG_EXTENT_INDEX_MASK;
  if (!init_done) return EDG_EXT_STATUS_NOT_READY;
  if (extent_pending_index >= 0) {
    fail(cycle, "extent command issued while another is pending in the model");
    return EDG_EXT_STATUS_NOT_READY;
  }
  if (owners == 0) return EDG_EXT_STATUS_NO_OWNER;
  int plain = 0, mixed_pools = 0;
  for (int h = 0; h < num_hosts; h++) {
    if (!(owners >> h & 1)) continue;
    mapping_t *current = extent_map[h][index];
    int valid = current && current->valid;
    if (cmd == EDG_EXT_CMD_ADD && valid) return EDG_EXT_STATUS_BUSY_MAP;
    if (cmd == EDG_EXT_CMD_RELEASE && !valid) return EDG_EXT_STATUS_NOT_VALID;
    if (cmd != EDG_EXT_CMD_RELEASE) continue;
    if (!current->coherent) plain = 1;
    else if (releasing && current->pool_extent != released_pool) mixed_pools = 1;
    else {
      releasing = 1;
      released_pool = current->pool_extent;
    }
  }
  if (cmd == EDG_EXT_CMD_ADD && reverse_map[pool_extent].coherent) return EDG_EXT_STATUS_COHERENT_BUSY;

  /* a coherent release names every owner of one coherent mapping and nothing else */
  if (releasing && (plain || mixed_pools)) return EDG_EXT_STATUS_COHERENT_BUSY;
  for (int h = 0; releasing && h < num_hosts; h++) {
    mapping_t *other = extent_map[h][index];
    if (!(owners >> h & 1) && other && other->valid && other->coherent && other->pool_extent == released_pool)
      return EDG_EXT_STATUS_COHERENT_BUSY;
  }
  if (cmd == EDG_EXT_CMD_ADD && trace_base != 0 && pool_extent >= trace_base) return EDG_EXT_STATUS_TRACE;

  extent_pending_index = index;
  extent_pending_owners = owners;
  extent_pending_cmd = cmd;
  extent_pending_coherent = cmd == EDG_EXT_CMD_ADD ? coherent != 0 : releasing;
  extent_pending_pool = cmd == EDG_EXT_CMD_ADD ? (uint32_t)pool_extent : released_pool;
  extent_old_until = INT64_MAX;
  extent_new_from = INT64_MAX;
  drained_count = 0;
  extent_serial++;
  if (coherent_release_pending()) {
    window_record_t *record = &window_records[extent_serial % WINDOW_RECORDS];
    record->serial = extent_serial;
    for (int h = 0; h < (int)EDG_MAX_HOSTS; h++) {
      record->first_gone[h] = INT64_MAX;
      record->last_valid[h] = -1;
    }
  }
  for (int h = 0; h < num_hosts; h++) {
    mapping_t *current = extent_map[h][index];
    extent_next[h] = NULL;
    if (!(owners >> h & 1)) continue;
    if (cmd == EDG_EXT_CMD_ADD)
      extent_next[h] = mapping_new(1, read, write, coherent != 0, (uint32_t)pool_extent);
    else if (current->coherent)
      extent_next[h] = mapping_new(0, current->read, current->write, 1, current->pool_extent);
  }
  return EDG_EXT_STATUS_OK;
}

int edg_model_ext_begin(int cmd, int owners, int index, int pool_extent, int read, int write, int init_done,
                        int64_t cycle)
{
  return edg_model_ext_begin_coherent(cmd, owners, index, pool_extent, read, write, 0, init_done, cycle);
}

static void candidate_drop(request_t *request, int drop)
{
  line_t *line = request->candidate[drop].line;
  line_t *kept = request->candidate[1 - drop].line;
  if (line && line != kept) {
    pending_remove(line, request);
    if (line->last_write[request->host] == request->uid) line->last_write[request->host] = 0;
  }
  if (drop == 0) request->candidate[0] = request->candidate[1];
  request->candidate_count = 1;
}

/* requests at the port up to the third cycle after the access phase of the EXT_CMD write see only the old map */
void edg_model_ext_armed(int64_t access_cycle)
{
  if (extent_pending_index < 0) return;
  extent_old_until = access_cycle + EXT_OLD_MAP_CYCLES;
  for (int h = 0; h < num_hosts; h++)
    for (int t = 0; t < (int)EDG_TAGS; t++) {
      request_t *request = tag_table[h][t];
      if (request && request->candidate_count == 2 && request->sent <= extent_old_until) candidate_drop(request, 1);
    }
}

/* requests from the setup phase of the status read that showed the end see only the new map */
void edg_model_ext_settled(int64_t access_cycle)
{
  if (extent_pending_index < 0) return;
  extent_new_from = access_cycle - 1;
  for (int h = 0; h < num_hosts; h++)
    for (int t = 0; t < (int)EDG_TAGS; t++) {
      request_t *request = tag_table[h][t];
      if (request && request->candidate_count == 2 && request->sent >= extent_new_from) candidate_drop(request, 0);
    }
}

/*
 * A request in the window of a coherent release may see the entry valid, releasing or cleared, and the requests of
 * one host see these states in that order. Its answer tells which map it saw when one candidate alone allows it.
 */
static void window_note_answer(const request_t *request, int opcode, int error, int64_t cycle)
{
  window_record_t *record = &window_records[request->window % WINDOW_RECORDS];
  int status = opcode == EDG_RSP_ERR && (error == EDG_ERR_UNMAPPED || error == EDG_ERR_NO_RIGHT || error == EDG_ERR_TRACE ||
                                        error == EDG_ERR_NOT_COHERENT)
                   ? error
                   : (int)EDG_ERR_NONE;
  int fits_old = request->candidate[0].status == status;
  int fits_new = request->candidate[1].status == status;
  int host = request->host;
  if (!request->window || request->candidate_count != 2 || record->serial != request->window || fits_old == fits_new)
    return;
  if (fits_old && request->sent > record->last_valid[host]) record->last_valid[host] = request->sent;
  if (fits_new && request->sent < record->first_gone[host]) record->first_gone[host] = request->sent;
  if (record->last_valid[host] > record->first_gone[host])
    fail(cycle, "host %d: a request at the port in cycle %lld saw the released entry valid after one in cycle %lld "
         "saw it gone", host, (long long)record->last_valid[host], (long long)record->first_gone[host]);
}

/* the B of an owner's write while a coherent release runs */
static void extent_note_write_done(const request_t *write, int64_t cycle)
{
  if (!coherent_release_pending() || !(extent_pending_owners >> write->host & 1)) return;
  if (drained_count == drained_size) {
    drained_size = drained_size ? 2 * drained_size : 256;
    drained_writes = (drained_write_t *)realloc(drained_writes, drained_size * sizeof(drained_write_t));
    if (!drained_writes) exit(2);
  }
  drained_writes[drained_count].sent = write->sent;
  drained_writes[drained_count].done = cycle;
  drained_count++;
}

/*
 * What the writes of the owners show of a coherent release so far: the last B of a write counted in the epoch
 * that the first map write retires, which the second epoch flip cannot precede; the old-epoch writes answered
 * from the earliest cycle of that map write; and the writes looked up between the flips, by the bound above,
 * that were answered after the first drain. Reads are left out, because an R does not name its request.
 */
static void drain_figures(int64_t figures[DRAIN_FIGURES])
{
  int64_t first_end = -1;
  figures[DRAIN_FIRST_WAITS] = 0;
  figures[DRAIN_SECOND_WAITS] = 0;
  for (size_t i = 0; i < drained_count; i++)
    if (drained_writes[i].sent <= extent_old_until && drained_writes[i].done > first_end)
      first_end = drained_writes[i].done;
  figures[DRAIN_FIRST_END] = first_end;
  if (extent_old_until == INT64_MAX) return;
  for (size_t i = 0; i < drained_count; i++) {
    const drained_write_t *write = &drained_writes[i];
    if (write->sent <= extent_old_until && write->done >= extent_old_until + 2) figures[DRAIN_FIRST_WAITS]++;
    if (write->sent > extent_old_until && write->sent <= first_end - EXT_LOOKUP_SLACK && write->done > first_end)
      figures[DRAIN_SECOND_WAITS]++;
  }
}

/* the figures of the coherent release running, or else of the last one */
int64_t edg_model_ext_drain(int which)
{
  int64_t live[DRAIN_FIGURES];
  const int64_t *figures = drain_last;
  if (coherent_release_pending()) {
    drain_figures(live);
    figures = live;
  }
  return which >= 0 && which < DRAIN_FIGURES ? figures[which] : -1;
}

/*
 * Both drains of a coherent release are over when it completes. Every owner request that can have been looked up
 * before the second epoch flip, and that passes decode under every map it may have seen, has completed at memory.
 * A read is complete when its line holds an R not yet claimed by a response for it.
 */
static void coherent_drain_check(int64_t cycle)
{
  int64_t figures[DRAIN_FIGURES];
  int64_t until = extent_old_until;
  if (until == INT64_MAX) {
    fail(cycle, "coherent release ended in the model without its EXT_CMD write");
    return;
  }
  drain_figures(figures);
  if (figures[DRAIN_FIRST_END] - EXT_LOOKUP_SLACK > until) until = figures[DRAIN_FIRST_END] - EXT_LOOKUP_SLACK;
  for (int pass = 0; pass < 2; pass++)
    for (int h = 0; h < num_hosts; h++) {
      if (!(extent_pending_owners >> h & 1)) continue;
      for (int t = 0; t < (int)EDG_TAGS; t++) {
        request_t *request = tag_table[h][t];
        int passes = 1;
        if (!request || request->sent > until) continue;
        for (int c = 0; c < request->candidate_count; c++)
          if (request->candidate[c].status != EDG_ERR_NONE) passes = 0;
        if (!passes) continue;
        line_t *line = request->candidate[0].line;
        if (request->op == (int)EDG_OP_EVC) continue;
        if (!op_reads(request->op)) {
          if (pass == 0 && !request->completed && !request->no_access)
            fail(cycle, "host %d tag %d: write to pool line 0x%llx sent at %lld had no B when the coherent release "
                 "ended, and its lookup came before the second epoch flip (first drain over at %lld)",
                 h, t, (unsigned long long)line->pool, (long long)request->sent,
                 (long long)figures[DRAIN_FIRST_END]);
          continue;
        }
        if (pass == 0) {
          line->drain_reads++;
          continue;
        }
        if (line->drain_reads == 0) continue;
        int returned = 0;
        for (const snapshot_t *snapshot = line->snapshots; snapshot; snapshot = snapshot->next)
          returned += snapshot->returned;
        if (returned < line->drain_reads)
          fail(cycle, "pool line 0x%llx: %d owner reads looked up before the second epoch flip, %d of them "
               "answered at memory when the coherent release ended", (unsigned long long)line->pool,
               line->drain_reads, returned);
        line->drain_reads = 0;
      }
    }
}

/* the command has completed, and cycle is the earliest it can have done so */
void edg_model_ext_end(int64_t cycle)
{
  if (extent_pending_index < 0) return;
  if (coherent_release_pending()) {
    coherent_drain_check(cycle);
    drain_figures(drain_last);
  }
  for (int h = 0; h < num_hosts; h++) {
    if (!(extent_pending_owners >> h & 1)) continue;
    mapping_t *old = extent_map[h][extent_pending_index];
    if (extent_pending_cmd == EDG_EXT_CMD_RELEASE && old) {
      old->dead_cycle = cycle;

      /* a write that reached memory before the testbench saw the end */
      for (int i = 0; i < RECENT_WRITES; i++)
        if (recent_writes[i].mapping == old && recent_writes[i].cycle >= cycle)
          fail(recent_writes[i].cycle, "host %d tag %d: write reached memory after its extent release completed at %lld",
               recent_writes[i].host, recent_writes[i].tag, (long long)cycle);
    }
    extent_map[h][extent_pending_index] = extent_pending_cmd == EDG_EXT_CMD_ADD ? extent_next[h] : NULL;
  }
  if (extent_pending_coherent) {
    reverse_entry_t *reverse = &reverse_map[extent_pending_pool];
    reverse->coherent = extent_pending_cmd == EDG_EXT_CMD_ADD;
    reverse->index = reverse->coherent ? extent_pending_index : 0;
  }
  extent_pending_index = -1;
  extent_old_until = INT64_MAX;
  extent_new_from = INT64_MAX;
  drained_count = 0;
}

/* a reset clears the maps and the reverse map, and abandons the command running */
static void extent_reset(int64_t cycle)
{
  for (int h = 0; h < (int)EDG_MAX_HOSTS; h++)
    for (int e = 0; e < (int)EDG_EXTENTS; e++) {
      if (extent_map[h][e]) extent_map[h][e]->dead_cycle = cycle;
      extent_map[h][e] = NULL;
    }
  memset(reverse_map, 0, sizeof(reverse_map));
  extent_pending_index = -1;
  extent_old_until = INT64_MAX;
  extent_new_from = INT64_MAX;
  drained_count = 0;
  drain_last[DRAIN_FIRST_END] = -1;
  drain_last[DRAIN_FIRST_WAITS] = 0;
  drain_last[DRAIN_SECOND_WAITS] = 0;
}

void edg_model_set_trace_base(int base) { trace_base = base; }

int64_t edg_model_pool_line(int host, int64_t host_line)
{
  mapping_t *mapping = extent_map[host][(host_line >> EDG_EXTENT_INDEX_SHIFT) & EDG_EXTENT_INDEX_MASK];
  if (!mapping || !mapping->valid) return -1;
  return (int64_t)(((uint64_t)mapping->pool_extent << EDG_EXTENT_INDEX_SHIFT) | ((uint64_t)host_line & EDG_EXTENT_OFFSET_MASK));
}

/* requests at the host ports */

void edg_model_request(int host, int tag, int op, int64_t host_line, int64_t mask, const svBitVecVal *data,
                       int poison, int64_t cycle)
{
  if (tag_table[host][tag]) {
    fail(cycle, "host %d reused busy tag %d (testbench fault)", host, tag);
    return;
  }
  request_t *request = (request_t *)checked_alloc(sizeof(request_t));
  request->uid = next_uid++;
  request->host = host;
  request->tag = tag;
  request->op = op;
  request->host_line = (uint64_t)host_line;
  request->mask = op == EDG_OP_WR ? ~0ull : (uint64_t)mask;
  request->poison = poison;
  request->sent = cycle;
  for (int i = 0; i < LINE_WORDS; i++) request->data[i] = data[i];
  tag_table[host][tag] = request;
  host_requests[host]++;

  int index = (int)(((uint64_t)host_line >> EDG_EXTENT_INDEX_SHIFT) & EDG_EXTENT_INDEX_MASK);
  mapping_t *seen = extent_map[host][index];
  int either = 0;
  if (extent_pending_index == index && (extent_pending_owners >> host & 1)) {
    if (cycle >= extent_new_from) seen = extent_next[host];
    else either = cycle > extent_old_until || extent_old_until == INT64_MAX;
  }
  decode(host, request->host_line, op, seen, &request->candidate[0]);
  request->candidate_count = 1;
  if (either) {
    decode(host, request->host_line, op, extent_next[host], &request->candidate[1]);
    request->candidate_count = 2;
    if (coherent_release_pending()) request->window = extent_serial;
  }

  trace_note_request(host, tag, op, request->candidate[0].pool, request->candidate[0].channel,
                     request->candidate[0].status, request->candidate_count > 1,
                     request->candidate[0].mapping && request->candidate[0].mapping->coherent, request->uid, cycle);

  candidate_t *first = &request->candidate[0];
  request->must_write =
      coherent_request(host, tag, op, first->pool, first->channel, request->candidate_count == 1 && first->status == EDG_ERR_NONE,
                       first->mapping && first->mapping->coherent, cycle);
  for (int c = 0; c < request->candidate_count; c++) {
    line_t *line = request->candidate[c].line;
    if (!line || op == (int)EDG_OP_EVC) continue;
    if (op_reads(op)) {
      request->prev_write = line->last_write[host];
    } else {
      for (int i = 0; i < line->pending_count; i++) {
        request_t *other = line->pending[i];
        if (other->host == host && op_reads(other->op) && !other->orphan && other->next_write == 0)
          other->next_write = request->uid;
      }
      line->last_write[host] = request->uid;
    }
    pending_add(line, request);
  }
}

static void request_free(request_t *request)
{
  /* a write answered before its B leaves no pointer behind */
  for (int c = 0; c < num_channels; c++) {
    for (command_t *command = channels[c].commands; command; command = command->next)
      if (command->write == request) command->write = NULL;
    for (beat_t *beat = channels[c].b_head; beat; beat = beat->next)
      if (beat->write == request) beat->write = NULL;
  }
  for (int c = 0; c < request->candidate_count; c++)
    if (request->candidate[c].line) pending_remove(request->candidate[c].line, request);
  if (tag_table[request->host][request->tag] == request) tag_table[request->host][request->tag] = NULL;
  free(request);
}

static int candidate_allows(const request_t *request, int status)
{
  for (int c = 0; c < request->candidate_count; c++)
    if (request->candidate[c].status == status) return 1;
  return 0;
}

static int same_data(const uint32_t *a, const uint32_t *b)
{
  return memcmp(a, b, LINE_WORDS * sizeof(uint32_t)) == 0;
}

static int check_read_order(request_t *request, snapshot_t *snapshot, int64_t cycle)
{
  if (request->prev_write) {
    uint64_t version = version_of(request->prev_write);
    if (version == 0 || version > snapshot->version) {
      fail(cycle, "host %d tag %d read line 0x%llx before the host's earlier write reached memory", request->host,
           request->tag, (unsigned long long)request->host_line);
      return 0;
    }
  }
  if (request->next_write) {
    uint64_t version = version_of(request->next_write);
    if (version != 0 && version <= snapshot->version) {
      fail(cycle, "host %d tag %d read line 0x%llx after the host's later write reached memory", request->host,
           request->tag, (unsigned long long)request->host_line);
      return 0;
    }
  }
  return 1;
}

static snapshot_t *claim_snapshot(line_t *line, int resp, const uint32_t *data, int poison, int compare_data)
{
  snapshot_t **link = &line->snapshots;
  for (snapshot_t *snapshot = line->snapshots; snapshot; link = &snapshot->next, snapshot = snapshot->next) {
    int given = snapshot->resp == (int)EDG_AXI_RESP_EXOKAY ? (int)EDG_AXI_RESP_OKAY : snapshot->resp;
    if (snapshot->commit_resp) given = snapshot->commit_resp;
    if (!snapshot->returned || given != resp) continue;
    if (compare_data && (snapshot->poison != poison || !same_data(snapshot->data, data))) continue;
    *link = snapshot->next;
    line->snapshot_count--;
    return snapshot;
  }
  return NULL;
}

void edg_model_response(int host, int tag, int opcode, const svBitVecVal *data, int poison, int error,
                        int load_class, int64_t cycle)
{
  request_t *request = tag_table[host][tag];
  if (!request) {
    fail(cycle, "host %d got a response with tag %d, which has no outstanding request", host, tag);
    return;
  }
  host_responses[host]++;
  load_class_count[host][load_class & 3]++;
  if (opcode == EDG_RSP_ERR) host_errors[host]++;
  window_note_answer(request, opcode, error, cycle);

  if (opcode == EDG_RSP_ERR && (error == EDG_ERR_UNMAPPED || error == EDG_ERR_NO_RIGHT || error == EDG_ERR_TRACE ||
                                error == EDG_ERR_NOT_COHERENT)) {
    if (!candidate_allows(request, error))
      fail(cycle, "host %d tag %d line 0x%llx: ERR %d, the map gives %d", host, tag,
           (unsigned long long)request->host_line, error, request->candidate[0].status);
    else if (request->issued)
      fail(cycle, "host %d tag %d: ERR %d for a request that reached memory", host, tag, error);
    request_free(request);
    return;
  }

  for (int c = 0; c < request->candidate_count; c++)
    if (request->candidate[c].status == EDG_ERR_NONE) {
      coherent_response(host, tag, request->candidate[c].channel,
                        request->candidate[c].mapping && request->candidate[c].mapping->coherent, 1, cycle);
      break;
    }
  if (!candidate_allows(request, EDG_ERR_NONE)) {
    fail(cycle, "host %d tag %d line 0x%llx: response opcode %d error %d, expected ERR %d", host, tag,
         (unsigned long long)request->host_line, opcode, error, request->candidate[0].status);
    request_free(request);
    return;
  }

  int expected_resp = EDG_AXI_RESP_OKAY;
  if (opcode == EDG_RSP_ERR && error == EDG_ERR_SLVERR) expected_resp = EDG_AXI_RESP_SLVERR;
  else if (opcode == EDG_RSP_ERR && error == EDG_ERR_DECERR) expected_resp = EDG_AXI_RESP_DECERR;
  else if (opcode == EDG_RSP_ERR) {
    fail(cycle, "host %d tag %d: unknown error code %d", host, tag, error);
    request_free(request);
    return;
  }

  if ((request->op == (int)EDG_OP_EVC || request->op == (int)EDG_OP_WB) && !request->completed && !request->issued) {
    request->no_access = 1;
    for (int c = 0; c < request->candidate_count; c++)
      if (request->candidate[c].status == EDG_ERR_NONE) {
        channels[request->candidate[c].channel].commands_seen++;

        /* the owner's data that such a WB carried reached memory by the snooping commit's write-back */
        if (request->op == (int)EDG_OP_WB && request->candidate[c].line)
          record_version(request->uid, request->candidate[c].line->version);
        break;
      }
  }
  if (op_reads(request->op)) {
    if (opcode == EDG_RSP_CMP) {
      fail(cycle, "host %d tag %d: CMP for a read", host, tag);
      request_free(request);
      return;
    }
    uint32_t words[LINE_WORDS];
    for (int i = 0; i < LINE_WORDS; i++) words[i] = data[i];
    snapshot_t *snapshot = NULL;
    candidate_t *used = NULL;
    for (int c = 0; c < request->candidate_count && !snapshot; c++) {
      if (request->candidate[c].status != EDG_ERR_NONE) continue;
      snapshot = claim_snapshot(request->candidate[c].line, expected_resp, words, poison, opcode == EDG_RSP_DATA);
      used = &request->candidate[c];
    }
    if (!snapshot) {
      if (opcode == EDG_RSP_DATA)
        fail(cycle, "host %d tag %d line 0x%llx: DATA (word0 0x%08x poison %d) is no value memory returned to a read of that line",
             host, tag, (unsigned long long)request->host_line, words[0], poison);
      else
        fail(cycle, "host %d tag %d line 0x%llx: ERR %d without a matching memory error", host, tag,
             (unsigned long long)request->host_line, error);
    } else {
      check_read_order(request, snapshot, cycle);
      if (used->mapping && used->mapping->dead_cycle >= 0 && snapshot->cycle >= used->mapping->dead_cycle)
        fail(cycle, "host %d tag %d: read reached memory at cycle %lld, after its extent release completed at %lld",
             host, tag, (long long)snapshot->cycle, (long long)used->mapping->dead_cycle);
      free(snapshot);
    }
  } else if (request->op == (int)EDG_OP_EVC || (request->op == (int)EDG_OP_WB && !request->completed && !request->issued)) {
    if (opcode == EDG_RSP_DATA) fail(cycle, "host %d tag %d: DATA for opcode %d", host, tag, request->op);
    else if (opcode == EDG_RSP_ERR)
      fail(cycle, "host %d tag %d: ERR %d for opcode %d, which made no memory access", host, tag, error, request->op);
    else if (request->op == (int)EDG_OP_WB && request->must_write)
      fail(cycle, "host %d tag %d: CMP of the owner's WB of pool line 0x%llx without its write", host, tag,
           (unsigned long long)request->candidate[0].pool);
  } else {
    if (opcode == EDG_RSP_DATA) fail(cycle, "host %d tag %d: DATA for a write", host, tag);
    else if (!request->completed)
      fail(cycle, "host %d tag %d: write answered before its B at memory", host, tag);
    else if (request->bresp != expected_resp)
      fail(cycle, "host %d tag %d: write answered with opcode %d error %d, memory gave BRESP %d", host, tag,
           opcode, error, request->bresp);
  }
  request_free(request);
}

void edg_model_host_down(int host, int64_t cycle)
{
  coherent_host_down(host);
  trace_note_host_down(host, cycle);
  for (int tag = 0; tag < (int)EDG_TAGS; tag++) {
    request_t *request = tag_table[host][tag];
    if (!request) continue;
    request->orphan = 1;
    request->down = cycle;
    tag_table[host][tag] = NULL;
    int on_line = 0;
    for (int c = 0; c < request->candidate_count; c++) {
      line_t *line = request->candidate[c].line;
      if (!line) continue;
      on_line = 1;

      /* a restart waits for every processed request, and a discarded one never reaches memory */
      line->last_write[host] = 0;
    }
    if (!on_line) free(request);
  }
}

/* memory side */

static command_t *command_new(int channel, int kind, int id, line_t *line, int64_t cycle)
{
  command_t *command = (command_t *)checked_alloc(sizeof(command_t));
  command->kind = kind;
  command->id = id;
  command->line = line;
  command->ready = cycle + mem_latency + (mem_jitter ? (int64_t)(rng_next(56 + channel) % (uint32_t)(mem_jitter + 1)) : 0);
  return command;
}

static void command_append(channel_t *channel, command_t *command)
{
  command_t **link = &channel->commands;
  while (*link) link = &(*link)->next;
  *link = command;
}

enum { INFLIGHT_ALL = 0, INFLIGHT_SECOND_CLASS = 1 };

static void inflight_count(channel_t *channel, const line_t *line, int step)
{
  int second = !first_class_extent[(line->pool >> EDG_EXTENT_INDEX_SHIFT) & EDG_EXTENT_INDEX_MASK];
  for (int which = 0; which < 2; which++) {
    if (which == INFLIGHT_SECOND_CLASS && !second) continue;
    channel->inflight[which] += step;
    if (channel->inflight[which] > channel->inflight_most[which])
      channel->inflight_most[which] = channel->inflight[which];
  }
}

static line_t *accept_address(int channel_index, int id, int64_t address, int len, int size, int burst,
                              int64_t cycle, const char *kind, int *log, fault_t *spent)
{
  channel_t *channel = &channels[channel_index];
  if (len != (int)EDG_AXI_LEN_SINGLE || size != (int)EDG_AXI_SIZE_LINE || burst != (int)EDG_AXI_BURST_INCR)
    fail(cycle, "channel %d %s id %d: len %d size %d burst %d", channel_index, kind, id, len, size, burst);
  if ((uint64_t)address & 0x3F) fail(cycle, "channel %d %s id %d: address 0x%llx is not line aligned", channel_index,
                                     kind, id, (unsigned long long)address);
  uint64_t channel_line = (uint64_t)address >> EDG_LINE_SHIFT;
  if (channel_line >> (EDG_POOL_LINE_BITS - channel_bits))
    fail(cycle, "channel %d %s id %d: address 0x%llx is beyond the channel", channel_index, kind, id,
         (unsigned long long)address);
  if (channel->id_busy[id]) fail(cycle, "channel %d %s reuses id %d while it is outstanding", channel_index, kind, id);
  channel->id_busy[id] = 1;
  *log = log_line(channel_line);
  if (!*log) channel->commands_seen++;
  fault_t *fault = fault_find(channel_index, channel_line, kind[0] == 'A' && kind[1] == 'W');
  memset(spent, 0, sizeof(*spent));
  if (fault) {
    *spent = *fault;
    fault->armed = 0;
  }
  line_t *line = line_get(pool_of(channel_index, channel_line));
  inflight_count(channel, line, 1);
  channel->id_line[id] = line;
  if (line->inflight)
    fail(cycle, "channel %d %s id %d to pool line 0x%llx while an earlier command to that line is outstanding",
         channel_index, kind, id, (unsigned long long)line->pool);
  line->inflight++;

  /* how soon a same-line command followed the completion of the one before it */
  if (!*log && line->completed_at > 0 && cycle - line->completed_at < GAP_BINS)
    same_line_gap[cycle - line->completed_at]++;
  return line;
}

static int mapping_live(const candidate_t *candidate, int64_t cycle)
{
  return candidate->mapping && (candidate->mapping->dead_cycle < 0 || cycle < candidate->mapping->dead_cycle);
}

static candidate_t *candidate_on(request_t *request, line_t *line)
{
  for (int c = 0; c < request->candidate_count; c++)
    if (request->candidate[c].line == line && request->candidate[c].status == EDG_ERR_NONE) return &request->candidate[c];
  return NULL;
}

void edg_mem_ar(int channel_index, int id, int64_t address, int len, int size, int burst, int64_t cycle)
{
  int log;
  fault_t fault;
  line_t *line = accept_address(channel_index, id, address, len, size, burst, cycle, "AR", &log, &fault);
  int live = 0, dead = 0;
  channels[channel_index].ar_cycle[id] = cycle;
  if (log) trace_note_log_read(channel_index, channel_line_of(line->pool), cycle);
  else trace_note_host_command(channel_index, line->pool, 0, cycle);
  for (int i = 0; i < line->pending_count && !log; i++) {
    request_t *request = line->pending[i];
    candidate_t *candidate = candidate_on(request, line);
    if (!op_reads(request->op) || !candidate) continue;
    if (mapping_live(candidate, cycle)) live++;
    else dead++;
  }
  int commit_resp = log ? 0 : coherent_own_access(channel_index, id, line->pool, EDG_OP_RD, cycle);
  if (log)
    ;
  else if (live + dead <= line->snapshot_count)
    fail(cycle, "channel %d AR id %d to pool line 0x%llx, which no outstanding read needs", channel_index, id,
         (unsigned long long)line->pool);
  else if (live == 0)
    fail(cycle, "channel %d AR id %d to pool line 0x%llx after the release of its extent completed", channel_index,
         id, (unsigned long long)line->pool);

  snapshot_t *snapshot = (snapshot_t *)checked_alloc(sizeof(snapshot_t));
  memcpy(snapshot->data, line->data, sizeof(snapshot->data));
  snapshot->poison = line->poison || line->inject == INJECT_POISON;
  snapshot->resp = line->inject == INJECT_SLVERR   ? (int)EDG_AXI_RESP_SLVERR
                   : line->inject == INJECT_DECERR ? (int)EDG_AXI_RESP_DECERR
                   : line->inject == INJECT_EXOKAY ? (int)EDG_AXI_RESP_EXOKAY
                                                   : (int)EDG_AXI_RESP_OKAY;
  if (fault.armed) {
    snapshot->resp = fault.resp;
    snapshot->poison = fault.poison;
    if (fault.data_mode == FAULT_DATA_ZERO) memset(snapshot->data, 0, sizeof(snapshot->data));
    else if (fault.data_mode == FAULT_DATA_START) start_record_line(snapshot->data);
  }
  snapshot->version = line->version;
  snapshot->cycle = cycle;
  snapshot->log = log;
  snapshot->commit_resp = commit_resp;
  if (!log) {
    snapshot->next = line->snapshots;
    line->snapshots = snapshot;
    line->snapshot_count++;
  }

  command_t *command = command_new(channel_index, CMD_READ, id, line, cycle);
  command->snapshot = snapshot;
  command->has_data = 1;
  command->log = log;
  command_append(&channels[channel_index], command);
}

void edg_mem_aw(int channel_index, int id, int64_t address, int len, int size, int burst, int64_t cycle)
{
  channel_t *channel = &channels[channel_index];
  int log;
  fault_t fault;
  line_t *line = accept_address(channel_index, id, address, len, size, burst, cycle, "AW", &log, &fault);
  channel->aw_cycle[id] = cycle;
  int candidates = 0;
  for (int i = 0; i < line->pending_count && !log; i++) {
    request_t *request = line->pending[i];
    candidate_t *candidate = candidate_on(request, line);
    if (op_writes(request->op) && candidate && !request->issued && mapping_live(candidate, cycle)) candidates++;
  }
  if (candidates == 0 && !log && !coherent_expects_write(channel_index, id, line->pool))
    fail(cycle, "channel %d AW id %d to pool line 0x%llx, which no outstanding write to a live extent needs",
         channel_index, id, (unsigned long long)line->pool);
  command_t *command = command_new(channel_index, CMD_WRITE, id, line, cycle);
  command->log = log;
  command->fault_resp = fault.armed ? fault.resp : -1;
  if (log) trace_note_log_write(channel_index, channel_line_of(line->pool), cycle);
  else command->stream_index = trace_note_host_command(channel_index, line->pool, 1, cycle);
  command_append(channel, command);
  if (channel->aw_count == ID_COUNT * 2) {
    fail(cycle, "channel %d has too many AW without W", channel_index);
    return;
  }
  channel->aw_waiting[(channel->aw_first + channel->aw_count++) % (ID_COUNT * 2)] = command;
}

static int byte_of(const uint32_t *words, int index) { return (int)(words[index / 4] >> (8 * (index % 4)) & 0xFF); }

static int enabled_bytes_equal(const uint32_t *a, const uint32_t *b, uint64_t mask)
{
  for (int i = 0; i < (int)EDG_LINE_BYTES; i++)
    if ((mask >> i & 1) && byte_of(a, i) != byte_of(b, i)) return 0;
  return 1;
}

void edg_mem_w(int channel_index, const svBitVecVal *data, int64_t strobe, int last, int user, int64_t cycle)
{
  channel_t *channel = &channels[channel_index];
  uint64_t mask = (uint64_t)strobe;
  uint32_t words[LINE_WORDS];
  for (int i = 0; i < LINE_WORDS; i++) words[i] = data[i];
  channel->write_beats++;
  if (!last) fail(cycle, "channel %d W beat without WLAST", channel_index);
  if (channel->aw_count == 0) {
    fail(cycle, "channel %d W beat before its AW", channel_index);
    return;
  }
  command_t *command = channel->aw_waiting[channel->aw_first];
  channel->aw_first = (channel->aw_first + 1) % (ID_COUNT * 2);
  channel->aw_count--;
  line_t *line = command->line;

  /* a spill write keeps its data as memory and answers no host */
  request_t *match = NULL;
  int owner_write = !command->log && coherent_take_write(channel_index, command->id, line->pool, words, mask, user, cycle);
  if (owner_write) channel->commands_seen--;
  if (command->log) trace_note_log_data(channel_index, channel_line_of(line->pool), words, mask, user, cycle);
  for (int i = 0; i < line->pending_count && !command->log && !owner_write; i++) {
    request_t *request = line->pending[i];
    candidate_t *candidate = candidate_on(request, line);
    if (!op_writes(request->op) || !candidate || request->issued) continue;
    if (request->mask != mask || request->poison != user || !enabled_bytes_equal(request->data, words, mask)) continue;
    if (!match || request->uid < match->uid) match = request;
  }
  if (command->log || owner_write)
    ;
  else if (!match) {
    fail(cycle, "channel %d W for id %d pool line 0x%llx (strobe 0x%016llx word0 0x%08x) matches no outstanding write",
         channel_index, command->id, (unsigned long long)line->pool, (unsigned long long)mask, words[0]);
  } else {
    candidate_t *candidate = candidate_on(match, line);
    match->prior_resp = coherent_own_access(channel_index, command->id, line->pool, match->op, cycle);
    if (!mapping_live(candidate, cycle))
      fail(cycle, "host %d tag %d: write reached memory after its extent release completed", match->host, match->tag);
    recent_write_t *recent = &recent_writes[recent_write_next++ % RECENT_WRITES];
    recent->cycle = cycle;
    recent->mapping = candidate->mapping;
    recent->host = match->host;
    recent->tag = match->tag;
    for (int i = 0; i < line->pending_count; i++) {
      request_t *other = line->pending[i];
      if (other != match && other->host == match->host && op_writes(other->op) && !other->issued &&
          !other->orphan == !match->orphan && other->uid < match->uid && candidate_on(other, line)) {
        fail(cycle, "host %d writes to pool line 0x%llx reached memory out of arrival order (tag %d before tag %d)",
             match->host, (unsigned long long)line->pool, match->tag, other->tag);
        break;
      }
    }
    match->issued = 1;
  }

  line->version++;
  if (match) record_version(match->uid, line->version);
  if (!command->log) trace_note_host_data(channel_index, command->stream_index, match ? match->uid : 0);
  command->write = match;
  command->has_data = 1;
  if (command->fault_resp == (int)EDG_AXI_RESP_SLVERR || command->fault_resp == (int)EDG_AXI_RESP_DECERR)
    command->resp = command->fault_resp;
  else if (line->inject == INJECT_SLVERR) command->resp = EDG_AXI_RESP_SLVERR;
  else if (line->inject == INJECT_DECERR) command->resp = EDG_AXI_RESP_DECERR;
  else {
    if (line->inject == INJECT_EXOKAY || command->fault_resp == (int)EDG_AXI_RESP_EXOKAY)
      command->resp = EDG_AXI_RESP_EXOKAY;
    for (int i = 0; i < (int)EDG_LINE_BYTES; i++) {
      if (!(mask >> i & 1)) continue;
      uint32_t shift = 8u * (uint32_t)(i % 4);
      line->data[i / 4] = (line->data[i / 4] & ~(0xFFu << shift)) | ((uint32_t)byte_of(words, i) << shift);
    }

    /* a partial write cannot repair the bytes it leaves, so it only ever sets the poison */
    if (mask == ~0ull) line->poison = user;
    else if (user) line->poison = 1;
  }
}

static void beat_append(beat_t **head, beat_t **tail, beat_t *beat)
{
  if (*tail) (*tail)->next = beat;
  else *head = beat;
  *tail = beat;
}

static int line_held(int channel_index, const line_t *line);
static void held_release(int channel_index, int64_t cycle);

/* one memory beat per cycle, the oldest command whose latency has passed */
void edg_mem_tick(int channel_index, int64_t cycle)
{
  channel_t *channel = &channels[channel_index];
  command_t **link = &channel->commands;
  held_release(channel_index, cycle);
  for (command_t *command = channel->commands; command; link = &command->next, command = command->next) {
    if (command->ready > cycle || !command->has_data || line_held(channel_index, command->line)) continue;
    *link = command->next;
    beat_t *beat = (beat_t *)checked_alloc(sizeof(beat_t));
    beat->id = command->id;
    beat->line = command->line;
    beat->log = command->log;
    if (command->kind == CMD_READ) {
      beat->resp = command->snapshot->resp;
      beat->user = command->snapshot->poison;
      memcpy(beat->data, command->snapshot->data, sizeof(beat->data));
      beat->snapshot = command->snapshot;
      beat_append(&channel->r_head, &channel->r_tail, beat);
    } else {
      beat->resp = command->resp;
      beat->write = command->write;
      beat_append(&channel->b_head, &channel->b_tail, beat);
    }
    free(command);
    return;
  }
}

int edg_mem_ready(int channel_index, int64_t cycle)
{
  if (cycle < channels[channel_index].hold_until) return 0;
  if (mem_stall_permille && (int)(rng_next(44 + channel_index) % 1000u) < mem_stall_permille) return 0;
  return 1;
}

int edg_mem_r_peek(int channel_index, int *id, svBitVecVal *data, int *resp, int *user)
{
  beat_t *beat = channels[channel_index].r_head;
  if (!beat) return 0;
  if (mem_gap_permille && (int)(rng_next(48 + channel_index) % 1000u) < mem_gap_permille) return 0;
  *id = beat->id;
  *resp = beat->resp;
  *user = beat->user;
  for (int i = 0; i < LINE_WORDS; i++) data[i] = beat->data[i];
  return 1;
}

void edg_mem_r_pop(int channel_index, int64_t cycle)
{
  channel_t *channel = &channels[channel_index];
  beat_t *beat = channel->r_head;
  if (!beat) {
    fail(cycle, "channel %d R handshake with no beat presented", channel_index);
    return;
  }
  channel->r_head = beat->next;
  if (!channel->r_head) channel->r_tail = NULL;
  channel->last_read_memory_cycles = cycle - channel->ar_cycle[beat->id];
  if (!beat->log) {
    channel->round_trip_sum += cycle - channel->ar_cycle[beat->id];
    channel->round_trip_count++;
  } else
    trace_note_log_answer(channel_index, channel_line_of(beat->line->pool), beat->resp, beat->user, cycle);
  channel->id_busy[beat->id] = 0;
  inflight_count(channel, beat->line, -1);
  beat->line->inflight--;
  beat->line->completed_at = cycle;
  beat->snapshot->returned = 1;
  if (beat->log) free(beat->snapshot);
  channel->read_beats++;
  if (beat->resp == (int)EDG_AXI_RESP_SLVERR || beat->resp == (int)EDG_AXI_RESP_DECERR) channel->mem_errors++;
  if (beat->user) channel->poison_beats++;
  free(beat);
}

/* mean cycles from AR or AW to R or B of the host commands of a channel, since the last restart */
void edg_mem_round_trip_restart(int channel_index)
{
  channels[channel_index].round_trip_sum = 0;
  channels[channel_index].round_trip_count = 0;
}

double edg_mem_round_trip_mean(int channel_index)
{
  const channel_t *channel = &channels[channel_index];
  return channel->round_trip_count ? (double)channel->round_trip_sum / (double)channel->round_trip_count : 0.0;
}

/* cycles from the AR handshake to the R handshake of the latest read on a channel */
int edg_mem_last_read_cycles(int channel_index)
{
  return (int)channels[channel_index].last_read_memory_cycles;
}

/* AW handshake to B handshake of the channel's latest write */
int edg_mem_last_write_cycles(int channel_index)
{
  return (int)channels[channel_index].last_write_memory_cycles;
}

int edg_mem_b_peek(int channel_index, int *id, int *resp)
{
  beat_t *beat = channels[channel_index].b_head;
  if (!beat) return 0;
  if (mem_gap_permille && (int)(rng_next(52 + channel_index) % 1000u) < mem_gap_permille) return 0;
  *id = beat->id;
  *resp = beat->resp;
  return 1;
}

void edg_mem_b_pop(int channel_index, int64_t cycle)
{
  channel_t *channel = &channels[channel_index];
  beat_t *beat = channel->b_head;
  if (!beat) {
    fail(cycle, "channel %d B handshake with no beat presented", channel_index);
    return;
  }
  channel->b_head = beat->next;
  if (!channel->b_head) channel->b_tail = NULL;
  channel->last_write_memory_cycles = cycle - channel->aw_cycle[beat->id];
  channel->id_busy[beat->id] = 0;
  inflight_count(channel, beat->line, -1);
  beat->line->inflight--;
  beat->line->completed_at = cycle;
  if (beat->resp == (int)EDG_AXI_RESP_SLVERR || beat->resp == (int)EDG_AXI_RESP_DECERR) channel->mem_errors++;
  if (beat->log) trace_note_log_done(channel_index, channel_line_of(beat->line->pool), beat->resp, cycle);
  else {
    channel->round_trip_sum += cycle - channel->aw_cycle[beat->id];
    channel->round_trip_count++;
  }
  if (!beat->log) coherent_note_b(channel_index, beat->id, beat->resp, cycle);
  if (beat->write) {
    extent_note_write_done(beat->write, cycle);
    beat->write->completed = 1;
    beat->write->bresp = beat->resp == (int)EDG_AXI_RESP_EXOKAY ? (int)EDG_AXI_RESP_OKAY : beat->resp;
    if (beat->write->prior_resp) beat->write->bresp = beat->write->prior_resp;
  }
  free(beat);
}

/* commands between the AR or AW handshake and the R or B handshake */
void edg_mem_first_class_extent(int pool_extent, int first_class)
{
  first_class_extent[pool_extent & EDG_EXTENT_INDEX_MASK] = (unsigned char)(first_class != 0);
}

int edg_mem_inflight(int channel_index, int which, int most)
{
  channel_t *channel = &channels[channel_index];
  which = which ? INFLIGHT_SECOND_CLASS : INFLIGHT_ALL;
  return most ? channel->inflight_most[which] : channel->inflight[which];
}

void edg_mem_inflight_restart(int channel_index)
{
  channel_t *channel = &channels[channel_index];
  channel->inflight_most[0] = channel->inflight[0];
  channel->inflight_most[1] = channel->inflight[1];
}

int64_t edg_mem_same_line_gap(int gap) { return gap >= 0 && gap < GAP_BINS ? (int64_t)same_line_gap[gap] : 0; }

int edg_mem_aw_waiting(int channel_index) { return channels[channel_index].aw_count; }

/* answers held back on chosen lines and given together, and address handshakes let through by count */

#define HELD_LINES 32

typedef struct {
  uint64_t held[HELD_LINES];
  int held_count;
  int64_t release_cycle;
  int address_gated;
  int address_left;
} answer_gate_t;

static answer_gate_t answer_gates[EDG_MAX_CHANNELS];

void edg_mem_hold_line(int channel_index, int64_t pool)
{
  answer_gate_t *gate = &answer_gates[channel_index];
  if (gate->held_count == HELD_LINES) {
    fail(-1, "channel %d: more than %d lines held at once", channel_index, HELD_LINES);
    return;
  }
  gate->held[gate->held_count++] = (uint64_t)pool;
}

static int line_held(int channel_index, const line_t *line)
{
  const answer_gate_t *gate = &answer_gates[channel_index];
  for (int i = 0; i < gate->held_count; i++)
    if (gate->held[i] == line->pool) return 1;
  return 0;
}

/* commands of held lines whose latency has passed and whose W has arrived */
int edg_mem_held_ready(int channel_index, int64_t cycle)
{
  int count = 0;
  for (const command_t *command = channels[channel_index].commands; command; command = command->next)
    if (line_held(channel_index, command->line) && command->has_data && command->ready <= cycle) count++;
  return count;
}

void edg_mem_release_held(int channel_index, int64_t cycle) { answer_gates[channel_index].release_cycle = cycle; }

/* Every held answer goes to the front of its queue in the release cycle, so an R and a B released
   together are presented together and handshake in one cycle while RREADY and BREADY are high. */
static void held_release(int channel_index, int64_t cycle)
{
  answer_gate_t *gate = &answer_gates[channel_index];
  channel_t *channel = &channels[channel_index];
  beat_t *r_first = NULL, *r_last = NULL, *b_first = NULL, *b_last = NULL;
  if (gate->held_count == 0 || gate->release_cycle <= 0 || cycle < gate->release_cycle) return;
  command_t **link = &channel->commands;
  while (*link) {
    command_t *command = *link;
    if (!line_held(channel_index, command->line)) {
      link = &command->next;
      continue;
    }
    if (!command->has_data || command->ready > cycle) {
      fail(cycle, "channel %d: held command id %d released before its %s", channel_index, command->id,
           command->has_data ? "latency passed" : "W beat");
      link = &command->next;
      continue;
    }
    *link = command->next;
    beat_t *beat = (beat_t *)checked_alloc(sizeof(beat_t));
    beat->id = command->id;
    beat->line = command->line;
    beat->log = command->log;
    if (command->kind == CMD_READ) {
      beat->resp = command->snapshot->resp;
      beat->user = command->snapshot->poison;
      memcpy(beat->data, command->snapshot->data, sizeof(beat->data));
      beat->snapshot = command->snapshot;
      beat_append(&r_first, &r_last, beat);
    } else {
      beat->resp = command->resp;
      beat->write = command->write;
      beat_append(&b_first, &b_last, beat);
    }
    free(command);
  }
  if (r_first) {
    r_last->next = channel->r_head;
    if (!channel->r_head) channel->r_tail = r_last;
    channel->r_head = r_first;
  }
  if (b_first) {
    b_last->next = channel->b_head;
    if (!channel->b_head) channel->b_tail = b_last;
    channel->b_head = b_first;
  }
  gate->held_count = 0;
  gate->release_cycle = 0;
}

/* host address handshakes still taken, a negative count opens the gate; log commands always pass */
void edg_mem_address_gate(int channel_index, int allowed)
{
  answer_gates[channel_index].address_gated = allowed >= 0;
  answer_gates[channel_index].address_left = allowed;
}

int edg_mem_address_open(int channel_index, int64_t address)
{
  const answer_gate_t *gate = &answer_gates[channel_index];
  return !gate->address_gated || gate->address_left > 0 || log_line((uint64_t)address >> EDG_LINE_SHIFT);
}

void edg_mem_address_taken(int channel_index, int64_t address)
{
  answer_gate_t *gate = &answer_gates[channel_index];
  if (gate->address_gated && gate->address_left > 0 && !log_line((uint64_t)address >> EDG_LINE_SHIFT))
    gate->address_left--;
}

/*
 * WB and EVC of hosts that went down, passed by decode and never at memory. The pool grants those at the port
 * before the fatal cycle, which the testbench sees only a few cycles later, so those sent close to it may also
 * have been discarded.
 */
#define DOWN_MARGIN 3

static int64_t orphan_grants(int channel_index, int certain)
{
  int64_t count = 0;
  for (uint32_t bucket = 0; bucket < LINE_BUCKETS; bucket++)
    for (line_t *line = line_table[bucket]; line; line = line->next)
      for (int i = 0; i < line->pending_count; i++) {
        request_t *request = line->pending[i];
        if (request->orphan != 1 || request->issued || request->completed) continue;
        if (request->op != (int)EDG_OP_WB && request->op != (int)EDG_OP_EVC) continue;
        const candidate_t *first = NULL;
        int all_pass = 1;
        for (int c = 0; c < request->candidate_count; c++) {
          if (request->candidate[c].status != EDG_ERR_NONE) all_pass = 0;
          else if (!first) first = &request->candidate[c];
        }
        if (!first || first->line != line || first->channel != channel_index) continue;
        if (certain && (!all_pass || request->sent > request->down - DOWN_MARGIN)) continue;
        count++;
      }
  return count;
}

int64_t edg_mem_count(int channel_index, int which)
{
  channel_t *channel = &channels[channel_index];
  switch (which) {
    case 5: return orphan_grants(channel_index, 1);
    case 6: return orphan_grants(channel_index, 0);
    case 0: return (int64_t)channel->read_beats;
    case 1: return (int64_t)channel->write_beats;
    case 2: return (int64_t)channel->mem_errors;
    case 3: return (int64_t)channel->poison_beats;
    default: return (int64_t)channel->commands_seen;
  }
}

int64_t edg_model_host_count(int host, int which)
{
  switch (which) {
    case 0: return (int64_t)host_requests[host];
    case 1: return (int64_t)host_responses[host];
    case 2: return (int64_t)host_errors[host];
    default: return (int64_t)load_class_count[host][(which - 3) & 3];
  }
}

void edg_model_seed_line(int64_t pool, svBitVecVal *data)
{
  for (int i = 0; i < LINE_WORDS; i++) data[i] = (uint32_t)mix64(seed ^ mix64((uint64_t)pool * 64 + (uint64_t)i));
}

/* a reset of the block drops requests and memory traffic and keeps memory contents */

static void channel_clear(channel_t *channel)
{
  while (channel->commands) {
    command_t *command = channel->commands;
    channel->commands = command->next;
    free(command);
  }
  for (beat_t *beat = channel->r_head, *next; beat; beat = next) {
    next = beat->next;
    free(beat);
  }
  for (beat_t *beat = channel->b_head, *next; beat; beat = next) {
    next = beat->next;
    free(beat);
  }
  channel->r_head = channel->r_tail = NULL;
  channel->b_head = channel->b_tail = NULL;
  channel->aw_first = channel->aw_count = 0;
  memset(channel->id_busy, 0, sizeof(channel->id_busy));
  channel->hold_until = 0;
  channel->inflight[0] = channel->inflight[1] = 0;
}

void edg_model_reset(int64_t cycle)
{
  coherent_reset();
  request_t **doomed = NULL;
  size_t doomed_count = 0, doomed_size = 0;
  for (uint32_t bucket = 0; bucket < LINE_BUCKETS; bucket++) {
    for (line_t *line = line_table[bucket]; line; line = line->next) {
      for (int i = 0; i < line->pending_count; i++) {
        request_t *request = line->pending[i];
        if (request->orphan == 2) continue;
        request->orphan = 2;
        if (doomed_count == doomed_size) {
          doomed_size = doomed_size ? 2 * doomed_size : 1024;
          doomed = (request_t **)realloc(doomed, doomed_size * sizeof(request_t *));
          if (!doomed) exit(2);
        }
        doomed[doomed_count++] = request;
      }
      line->pending_count = 0;
      line->inflight = 0;
      while (line->snapshots) {
        snapshot_t *snapshot = line->snapshots;
        line->snapshots = snapshot->next;
        free(snapshot);
      }
      line->snapshot_count = 0;
      memset(line->last_write, 0, sizeof(line->last_write));
    }
  }
  for (int h = 0; h < (int)EDG_MAX_HOSTS; h++)
    for (int t = 0; t < (int)EDG_TAGS; t++) {
      request_t *request = tag_table[h][t];
      tag_table[h][t] = NULL;
      if (request && request->orphan != 2) free(request);
    }
  for (size_t i = 0; i < doomed_count; i++) free(doomed[i]);
  free(doomed);
  for (int c = 0; c < (int)EDG_MAX_CHANNELS; c++) channel_clear(&channels[c]);
  memset(faults, 0, sizeof(faults));
  extent_reset(cycle);
  trace_base = 0;
  trace_note_reset(cycle);
  replay_note_reset(cycle);
  memset(host_requests, 0, sizeof(host_requests));
  memset(host_responses, 0, sizeof(host_responses));
  memset(host_errors, 0, sizeof(host_errors));
  for (int c = 0; c < (int)EDG_MAX_CHANNELS; c++) {
    channels[c].read_beats = channels[c].write_beats = channels[c].mem_errors = 0;
    channels[c].poison_beats = channels[c].commands_seen = 0;
  }
}

/* end of test, with every request answered and memory idle */
void edg_model_final(int64_t cycle)
{
  for (int h = 0; h < num_hosts; h++)
    for (int t = 0; t < (int)EDG_TAGS; t++) {
      request_t *request = tag_table[h][t];
      if (request)
        fail(cycle, "host %d tag %d (opcode %d line 0x%llx, sent at %lld) was never answered", h, t, request->op,
             (unsigned long long)request->host_line, (long long)request->sent);
    }
  for (int c = 0; c < num_channels; c++) {
    channel_t *channel = &channels[c];
    if (channel->commands || channel->r_head || channel->b_head || channel->aw_count)
      fail(cycle, "channel %d still has memory traffic at the end", c);
  }
  coherent_final(cycle);
}

/* weighted shares with per-host ceilings, the excess shared by weight */

void edg_share_set(int host, double weight, double ceiling)
{
  share_weight[host] = weight;
  share_ceiling[host] = ceiling;
}

/* s[h] = min(ceiling[h], weight[h] x L) adding up to the capacity; returns L, or -1 when the
   ceilings add up to less than the capacity and no L exists */
double edg_share_solve(int hosts, double capacity)
{
  int fixed[EDG_MAX_HOSTS] = {0};
  double remaining = capacity;
  for (int h = 0; h < hosts; h++) share_result[h] = 0.0;
  for (int round = 0; round <= hosts; round++) {
    double weight_sum = 0.0;
    for (int h = 0; h < hosts; h++)
      if (!fixed[h]) weight_sum += share_weight[h];
    if (weight_sum <= 0.0) break;
    double level = remaining / weight_sum;
    int capped = 0;
    for (int h = 0; h < hosts; h++) {
      if (fixed[h]) continue;
      if (share_weight[h] * level > share_ceiling[h]) {
        share_result[h] = share_ceiling[h];
        fixed[h] = 1;
        capped = 1;
      }
    }
    if (!capped) {
      for (int h = 0; h < hosts; h++)
        if (!fixed[h]) share_result[h] = share_weight[h] * level;
      return level;
    }
    remaining = capacity;
    for (int h = 0; h < hosts; h++)
      if (fixed[h]) remaining -= share_result[h];
  }
  return -1.0;
}

double edg_share_get(int host) { return share_result[host]; }

void edg_mem_report(void)
{
  for (int c = 0; c < num_channels; c++) {
    channel_t *channel = &channels[c];
    int commands = 0, waiting = 0, r_beats = 0, b_beats = 0;
    for (command_t *command = channel->commands; command; command = command->next) {
      commands++;
      if (!command->has_data) waiting++;
    }
    for (beat_t *beat = channel->r_head; beat; beat = beat->next) r_beats++;
    for (beat_t *beat = channel->b_head; beat; beat = beat->next) b_beats++;
    printf("memory channel %d: %d commands queued (%d awaiting W), %d AW without W, %d R and %d B beats waiting\n", c,
           commands, waiting, channel->aw_count, r_beats, b_beats);
    if (channel->commands)
      printf("memory channel %d: oldest command id %d kind %d ready at cycle %lld\n", c, channel->commands->id,
             channel->commands->kind, (long long)channel->commands->ready);
  }
}

/* memory contents saved before a capture and put back before each replay; the trace region keeps the log */

typedef struct saved_line {
  uint64_t pool;
  uint32_t data[LINE_WORDS];
  int poison;
  struct saved_line *next;
} saved_line_t;

static saved_line_t *saved_lines[LINE_BUCKETS];
static int saved_taken;

static int in_trace_region(uint64_t pool)
{
  return trace_base != 0 && (int)((pool >> EDG_EXTENT_INDEX_SHIFT) & EDG_EXTENT_INDEX_MASK) >= trace_base;
}

static uint32_t saved_bucket(uint64_t pool) { return (uint32_t)(mix64(pool) & (LINE_BUCKETS - 1)); }

static saved_line_t *saved_find(uint64_t pool)
{
  for (saved_line_t *saved = saved_lines[saved_bucket(pool)]; saved; saved = saved->next)
    if (saved->pool == pool) return saved;
  return NULL;
}

/* returns the number of lines saved */
int edg_mem_snapshot(int64_t cycle)
{
  int count = 0;
  for (uint32_t bucket = 0; bucket < LINE_BUCKETS; bucket++) {
    while (saved_lines[bucket]) {
      saved_line_t *saved = saved_lines[bucket];
      saved_lines[bucket] = saved->next;
      free(saved);
    }
  }
  for (uint32_t bucket = 0; bucket < LINE_BUCKETS; bucket++)
    for (line_t *line = line_table[bucket]; line; line = line->next) {
      if (in_trace_region(line->pool)) continue;
      if (line->inflight)
        fail(cycle, "memory snapshot taken while pool line 0x%llx has a command outstanding", (unsigned long long)line->pool);
      saved_line_t *saved = (saved_line_t *)checked_alloc(sizeof(saved_line_t));
      saved->pool = line->pool;
      memcpy(saved->data, line->data, sizeof(saved->data));
      saved->poison = line->poison;
      saved->next = saved_lines[saved_bucket(line->pool)];
      saved_lines[saved_bucket(line->pool)] = saved;
      count++;
    }
  saved_taken = 1;
  return count;
}

/*
 * Lines first touched after the snapshot go back to their seed contents. The version still counts up, so reads
 * ordered against earlier writes stay ordered, and the writes of the undone run no longer count as a host's last.
 * Returns the number of lines whose contents changed.
 */
int edg_mem_restore(int64_t cycle)
{
  int changed = 0;
  if (!saved_taken) {
    fail(cycle, "memory restore without a snapshot");
    return 0;
  }
  for (uint32_t bucket = 0; bucket < LINE_BUCKETS; bucket++)
    for (line_t *line = line_table[bucket]; line; line = line->next) {
      uint32_t data[LINE_WORDS];
      int poison = 0;
      if (in_trace_region(line->pool)) continue;
      if (line->inflight)
        fail(cycle, "memory restore while pool line 0x%llx has a command outstanding", (unsigned long long)line->pool);
      saved_line_t *saved = saved_find(line->pool);
      if (saved) {
        memcpy(data, saved->data, sizeof(data));
        poison = saved->poison;
      } else {
        for (int i = 0; i < LINE_WORDS; i++) data[i] = (uint32_t)mix64(seed ^ mix64(line->pool * 64 + (uint64_t)i));
      }
      if (!same_data(data, line->data) || poison != line->poison) changed++;
      memcpy(line->data, data, sizeof(data));
      line->poison = poison;
      line->version++;
      memset(line->last_write, 0, sizeof(line->last_write));
    }
  return changed;
}

/* contents of one pool line, without side effects on the checks */
void edg_mem_peek(int64_t pool, svBitVecVal *data, int *poison)
{
  line_t *line = line_get((uint64_t)pool);
  for (int i = 0; i < LINE_WORDS; i++) data[i] = line->data[i];
  *poison = line->poison;
}

#ifdef __cplusplus
}
#endif

