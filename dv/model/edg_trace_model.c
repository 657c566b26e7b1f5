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
#define TIME_MASK ((1ull << EDG_TIME_BITS) - 1)
#define SEQ_MASK ((1u << EDG_RECORD_SEQ_BITS) - 1)
#define SEQ_HALF (1u << (EDG_RECORD_SEQ_BITS - 1))
#define PRINT_LIMIT 8

/* The specification fixes the delay from a trigger or a stop cause to the channels but gives no
   figure, so the model bounds it. Triggers whose cuts lie closer than the race window may fire in
   either order, because a host or range trigger is known only at decode. */
#define CAUSE_DELAY_MOST 16
#define TRIGGER_RACE_CYCLES 16
#define STOPPED_LATE_CYCLES 64

/* The specification gives no delay from a failed B or a start to TRACE_DAMAGED, so a reading within this many
   cycles of a change may show the value before or after it. A start is taken to clear the damage at its cut, the
   earliest cycle it can, and reaches the channels five cycles later. */
#define DAMAGE_LATE_CYCLES 16

enum {
  RESULT_COMMITS = 0,
  RESULT_LOST = 1,
  RESULT_LINES = 2,
  RESULT_RING_MOST = 3,
  RESULT_GAPS = 4,
  RESULT_FIRST_INDEX = 5,
  RESULT_STOP_DELAY = 6,
  RESULT_POST_CUT = 7,
  RESULT_WRAPPED = 8,
  RESULT_COUNT = 9
};

enum { GLOBAL_CAUSE = 0, GLOBAL_CUT_CYCLE = 1, GLOBAL_STOP_CYCLE = 2, GLOBAL_STOPPED_DELAY = 3, GLOBAL_COUNT = 4 };

typedef struct {
  int tag;
  int op;
  int channel;
  int status;
  int ambiguous;
  int coherent;
  uint64_t pool;
  uint64_t uid;
  int64_t cycle;
  int logged;
  int walked;
  int walk_commands;
} sent_t;

typedef struct {
  sent_t *items;
  size_t count;
  size_t size;
} sent_list_t;

typedef struct {
  uint64_t pool;
  uint64_t uid;
  int64_t cycle;
  int write;
} axi_command_t;

typedef struct {
  axi_command_t *commands;
  size_t command_count;
  size_t command_size;
  int64_t *spill_cycles;
  size_t spill_count;
  size_t spill_size;
  uint32_t (*spill_words)[LINE_WORDS];
  unsigned char *spill_failed;
  size_t spill_words_size;
  long spill_data;
  long spill_done;
  int64_t last_done;
  long log_reads;
  int counters_read;
  int64_t records_reg;
  int64_t dropped_reg;
  int64_t spilled_reg;
  int64_t result[RESULT_COUNT];
} trace_channel_t;

typedef struct {
  int type;
  int cause;
  int host;
  int op;
  int tag;
  uint64_t line;
  uint32_t seq;
  uint64_t time;
} record_t;

static sent_list_t sent[EDG_MAX_HOSTS];
static trace_channel_t trace_channels[EDG_MAX_CHANNELS];

static int time_known;
static int64_t time_offset;

/* the first cycle in which a host went inactive, -1 when none has; only a fatal walk makes poison evictions */
static int64_t first_down = -1;

static struct {
  int armed;
  int64_t arm_cycle;
  int ctrl;
  int host_mask;
  uint64_t range_base;
  uint64_t range_limit;
  uint64_t window_start;
  uint64_t window_end;
  uint32_t record_limit;
  int ring_lines;
  int64_t stop_command_cycle;
  int seen_capturing;
  int capturing_ended;
  int stopped_seen;
  int64_t stopped_cycle;
  int64_t last_clear_read;
  int status_cause;
  int status_lost;
  int start_known;
  int64_t start_cycle;
  int64_t global[GLOBAL_COUNT];
} capture;

/* TRACE_DAMAGED of each channel as a list of changes */
typedef struct {
  int64_t cycle;
  int valid;
  uint64_t line;
} damage_change_t;

typedef struct {
  damage_change_t *changes;
  size_t count;
  size_t size;
} damage_list_t;

static damage_list_t damage[EDG_MAX_CHANNELS];

static void start_resolve(int64_t now);
static void damage_push(int channel, int64_t cycle, int valid, uint64_t line);
static int damage_any_at(int64_t cycle);

static int check_errors;
static int check_prints;

#if defined(__GNUC__)
static void check_fail(int64_t cycle, const char *format, ...) __attribute__((format(printf, 2, 3)));
#endif

static void check_fail(int64_t cycle, const char *format, ...)
{
  char text[512];
  va_list args;
  check_errors++;
  if (check_prints++ >= 3 * PRINT_LIMIT) return;
  va_start(args, format);
  vsnprintf(text, sizeof(text), format, args);
  va_end(args);
  model_fail(cycle, "capture: %s", text);
}

static void *grow(void *items, size_t *size, size_t item)
{
  size_t next = *size ? 2 * *size : 1024;
  void *moved = realloc(items, next * item);
  if (!moved) {
    fprintf(stderr, "capture model: out of memory\n");
    exit(2);
  }
  *size = next;
  return moved;
}

/* time base, known from the TIME registers */

static int64_t signed_time(uint64_t difference)
{
  difference &= TIME_MASK;
  return difference >= (1ull << (EDG_TIME_BITS - 1)) ? (int64_t)difference - (int64_t)(1ull << EDG_TIME_BITS)
                                                     : (int64_t)difference;
}

static uint64_t time_at(int64_t cycle) { return (uint64_t)(cycle + time_offset) & TIME_MASK; }

static int64_t cycle_of(uint64_t time, int64_t near) { return near + signed_time(time - time_at(near)); }

static int in_window(uint64_t time)
{
  return ((time - capture.window_start) & TIME_MASK) < ((capture.window_end - capture.window_start) & TIME_MASK);
}

/* the time base read in a cycle, which must agree with what it read before */
void edg_trace_time(int64_t cycle, int64_t time)
{
  if (time_known && time_at(cycle) != ((uint64_t)time & TIME_MASK))
    model_fail(cycle, "capture: the time base reads 0x%012llx, 0x%012llx by its count since the last reading",
               (unsigned long long)time, (unsigned long long)time_at(cycle));
  time_offset = time - cycle;
  time_known = 1;
}

/* the time base loaded by a write, to be confirmed by a read */
void edg_trace_time_load(int64_t cycle, int64_t time)
{
  time_offset = time - cycle;
  time_known = 1;
}

int64_t edg_trace_time_of(int64_t cycle) { return (int64_t)time_at(cycle); }

int64_t edg_trace_cycle_of(int64_t time, int64_t near) { return cycle_of((uint64_t)time, near); }

/* requests and memory commands */

void trace_note_request(int host, int tag, int op, uint64_t pool, int channel, int status, int ambiguous,
                        int coherent, uint64_t uid, int64_t cycle)
{
  sent_list_t *list = &sent[host];
  if (list->count == list->size) list->items = (sent_t *)grow(list->items, &list->size, sizeof(sent_t));
  sent_t *item = &list->items[list->count++];
  memset(item, 0, sizeof(*item));
  item->tag = tag;
  item->op = op;
  item->channel = status == EDG_ERR_NONE ? channel : -1;
  item->status = status;
  item->ambiguous = ambiguous;
  item->coherent = coherent;
  item->pool = pool;
  item->uid = uid;
  item->cycle = cycle;
}

void trace_note_host_down(int host, int64_t cycle)
{
  (void)host;
  if (first_down < 0) first_down = cycle;
}

long trace_note_host_command(int channel, uint64_t pool, int write, int64_t cycle)
{
  trace_channel_t *state = &trace_channels[channel];
  if (state->command_count == state->command_size)
    state->commands = (axi_command_t *)grow(state->commands, &state->command_size, sizeof(axi_command_t));
  axi_command_t *command = &state->commands[state->command_count];
  command->pool = pool;
  command->uid = 0;
  command->cycle = cycle;
  command->write = write;
  return (long)state->command_count++;
}

void trace_note_host_data(int channel, long index, uint64_t uid)
{
  trace_channel_t *state = &trace_channels[channel];
  if (index >= 0 && (size_t)index < state->command_count) state->commands[index].uid = uid;
}

void trace_note_log_write(int channel, uint64_t channel_line, int64_t cycle)
{
  trace_channel_t *state = &trace_channels[channel];
  uint64_t expected = model_log_first_line() + state->spill_count;
  if (!capture.armed)
    model_fail(cycle, "capture: channel %d spill write to channel line 0x%llx with no capture armed", channel,
               (unsigned long long)channel_line);
  else if (capture.stopped_seen)
    model_fail(cycle, "capture: channel %d spill write to channel line 0x%llx after TRACE_STATUS.stopped", channel,
               (unsigned long long)channel_line);
  if (channel_line != expected)
    model_fail(cycle, "capture: channel %d spill write %zu to channel line 0x%llx, expected 0x%llx", channel,
               state->spill_count, (unsigned long long)channel_line, (unsigned long long)expected);
  if (state->spill_count == state->spill_size)
    state->spill_cycles = (int64_t *)grow(state->spill_cycles, &state->spill_size, sizeof(int64_t));
  state->spill_cycles[state->spill_count++] = cycle;
}

/* region line n of a channel line, -1 outside the region */
static int64_t region_line(uint64_t channel_line)
{
  uint64_t first = model_log_first_line();
  return channel_line >= first ? (int64_t)(channel_line - first) : -1;
}

static void spill_words_room(trace_channel_t *state, size_t line)
{
  while (line >= state->spill_words_size) {
    size_t old = state->spill_words_size;
    size_t next = old ? 2 * old : 1024;
    state->spill_words = (uint32_t(*)[LINE_WORDS])realloc(state->spill_words, next * sizeof(*state->spill_words));
    state->spill_failed = (unsigned char *)realloc(state->spill_failed, next);
    if (!state->spill_words || !state->spill_failed) {
      fprintf(stderr, "capture model: out of memory\n");
      exit(2);
    }
    memset(state->spill_failed + old, 0, next - old);
    state->spill_words_size = next;
  }
}

void trace_note_log_data(int channel, uint64_t channel_line, const uint32_t *data, uint64_t strobe, int user,
                         int64_t cycle)
{
  trace_channel_t *state = &trace_channels[channel];
  int64_t line = region_line(channel_line);
  if (strobe != ~0ull || user != 0)
    model_fail(cycle, "capture: channel %d spill W with strobe 0x%016llx and WUSER %d", channel,
               (unsigned long long)strobe, user);
  state->spill_data++;
  if (line < 0) return;
  spill_words_room(state, (size_t)line);
  memcpy(state->spill_words[line], data, sizeof(state->spill_words[line]));
}

/* a failed spill write leaves memory as it was, and the lowest such line of the capture is kept */
void trace_note_log_done(int channel, uint64_t channel_line, int resp, int64_t cycle)
{
  trace_channel_t *state = &trace_channels[channel];
  int64_t line = region_line(channel_line);
  state->spill_done++;
  state->last_done = cycle;
  if (capture.stopped_seen)
    model_fail(cycle, "capture: channel %d spill B after TRACE_STATUS.stopped", channel);
  if (resp != (int)EDG_AXI_RESP_SLVERR && resp != (int)EDG_AXI_RESP_DECERR) return;
  if (line < 0) return;
  spill_words_room(state, (size_t)line);
  state->spill_failed[line] = 1;
  start_resolve(cycle);
  uint64_t held;
  if (!capture.start_known)
    model_fail(cycle, "capture: channel %d spill write failed before any start the model knows of", channel);
  if (!trace_damage_at(channel, cycle, &held) || (uint64_t)line < held) damage_push(channel, cycle, 1, (uint64_t)line);
}

void trace_note_log_read(int channel, uint64_t channel_line, int64_t cycle)
{
  (void)channel_line;
  (void)cycle;
  trace_channels[channel].log_reads++;
}

static void spill_clear(trace_channel_t *state)
{
  if (state->spill_failed) memset(state->spill_failed, 0, state->spill_words_size);
  state->spill_count = 0;
  state->spill_data = 0;
  state->spill_done = 0;
  state->last_done = -1;
  state->counters_read = 0;
  memset(state->result, 0, sizeof(state->result));
}

void trace_note_reset(int64_t cycle)
{
  (void)cycle;
  for (int h = 0; h < (int)EDG_MAX_HOSTS; h++) sent[h].count = 0;
  for (int c = 0; c < (int)EDG_MAX_CHANNELS; c++) {
    trace_channels[c].command_count = 0;
    trace_channels[c].log_reads = 0;
    spill_clear(&trace_channels[c]);
  }
  memset(&capture, 0, sizeof(capture));
  time_known = 0;
  first_down = -1;
  for (int c = 0; c < (int)EDG_MAX_CHANNELS; c++) damage[c].count = 0;
}

/* capture control as the testbench programmed it */

void edg_trace_arm(int64_t arm_cycle, int ctrl, int host_mask, int64_t range_base, int64_t range_limit,
                   int64_t window_start, int64_t window_end, int record_limit, int ring_lines)
{
  if (!time_known) model_fail(arm_cycle, "capture: armed before the time base was read");
  memset(&capture, 0, sizeof(capture));
  capture.armed = 1;
  capture.arm_cycle = arm_cycle;
  capture.ctrl = ctrl;
  capture.host_mask = host_mask;
  capture.range_base = (uint64_t)range_base;
  capture.range_limit = (uint64_t)range_limit;
  capture.window_start = (uint64_t)window_start & TIME_MASK;
  capture.window_end = (uint64_t)window_end & TIME_MASK;
  capture.record_limit = (uint32_t)record_limit;
  capture.ring_lines = ring_lines;
  capture.stop_command_cycle = -1;
  capture.last_clear_read = -1;
  for (int c = 0; c < (int)EDG_MAX_CHANNELS; c++) spill_clear(&trace_channels[c]);
  start_resolve(arm_cycle);
}

void edg_trace_stop_command(int64_t cycle)
{
  if (capture.stop_command_cycle < 0) capture.stop_command_cycle = cycle;
}

/* every TRACE_STATUS reading of a capture, with the cycle whose state it returns */
void edg_trace_status_seen(int64_t cycle, int status)
{
  int armed = (int)EDG_FIELD_GET(status, EDG_TRACE_STATUS_ARMED);
  int capturing = (int)EDG_FIELD_GET(status, EDG_TRACE_STATUS_CAPTURING);
  int stopped = (int)EDG_FIELD_GET(status, EDG_TRACE_STATUS_STOPPED);
  int damaged = (int)EDG_FIELD_GET(status, EDG_TRACE_STATUS_DAMAGED);
  start_resolve(cycle);
  if (damaged != damage_any_at(cycle) && damaged != damage_any_at(cycle - DAMAGE_LATE_CYCLES))
    model_fail(cycle, "capture: TRACE_STATUS 0x%03x, damaged should be %d", status, damage_any_at(cycle));
  if (!capture.armed) return;
  if (armed + capturing + stopped > 1)
    model_fail(cycle, "capture: TRACE_STATUS 0x%03x shows more than one of armed, capturing and stopped", status);
  if (capture.stopped_seen) {
    if (!stopped) model_fail(cycle, "capture: TRACE_STATUS 0x%03x, stopped fell without a new arm", status);
    return;
  }
  if (capturing) {
    if (capture.capturing_ended) model_fail(cycle, "capture: TRACE_STATUS.capturing rose again in one capture");
    capture.seen_capturing = 1;
  } else if (capture.seen_capturing) {
    capture.capturing_ended = 1;
  }
  if (armed && capture.seen_capturing) model_fail(cycle, "capture: TRACE_STATUS.armed after capturing");
  if (!stopped) {
    capture.last_clear_read = cycle;
    return;
  }

  /* stopped: every spill write has its B, and none follows */
  capture.stopped_seen = 1;
  capture.stopped_cycle = cycle;
  capture.status_cause = (int)EDG_FIELD_GET(status, EDG_TRACE_STATUS_STOP_CAUSE);
  capture.status_lost = (int)EDG_FIELD_GET(status, EDG_TRACE_STATUS_LOST);
  int64_t last = -1;
  for (int c = 0; c < model_channels(); c++) {
    trace_channel_t *state = &trace_channels[c];
    if ((long)state->spill_count != state->spill_done || (long)state->spill_count != state->spill_data)
      model_fail(cycle, "capture: TRACE_STATUS.stopped with channel %d at %zu spill AW, %ld W and %ld B", c,
                 state->spill_count, state->spill_data, state->spill_done);
    if (state->last_done >= cycle)
      model_fail(cycle, "capture: TRACE_STATUS.stopped in cycle %lld, channel %d's last spill B came in cycle %lld",
                 (long long)cycle, c, (long long)state->last_done);
    if (state->last_done > last) last = state->last_done;
  }
  capture.global[GLOBAL_STOPPED_DELAY] = last >= 0 ? cycle - last : -1;
  if (last >= 0 && capture.last_clear_read > last + STOPPED_LATE_CYCLES)
    model_fail(cycle, "capture: TRACE_STATUS.stopped still clear in cycle %lld, %lld cycles after the last spill B",
               (long long)capture.last_clear_read, (long long)(capture.last_clear_read - last));
}

void edg_trace_counters(int channel, int64_t records, int64_t dropped, int64_t spilled)
{
  trace_channel_t *state = &trace_channels[channel];
  state->records_reg = records;
  state->dropped_reg = dropped;
  state->spilled_reg = spilled;
  state->counters_read = 1;
}

/* records */

static uint64_t field_of(const uint32_t *words, unsigned shift, unsigned bits)
{
  uint64_t value = 0;
  for (unsigned b = 0; b < bits; b++) {
    unsigned at = shift + b;
    value |= (uint64_t)(words[at / 32] >> (at % 32) & 1u) << b;
  }
  return value;
}

static void record_parse(const uint32_t *words, record_t *record)
{
  record->type = (int)field_of(words, EDG_RECORD_TYPE_SHIFT, EDG_RECORD_TYPE_BITS);
  record->cause = (int)field_of(words, EDG_RECORD_CAUSE_SHIFT, EDG_RECORD_CAUSE_BITS);
  record->host = (int)field_of(words, EDG_RECORD_HOST_SHIFT, EDG_RECORD_HOST_BITS);
  record->op = (int)field_of(words, EDG_RECORD_OPCODE_SHIFT, EDG_RECORD_OPCODE_BITS);
  record->tag = (int)field_of(words, EDG_RECORD_TAG_SHIFT, EDG_RECORD_TAG_BITS);
  record->line = field_of(words, EDG_RECORD_LINE_SHIFT, EDG_RECORD_LINE_BITS);
  record->seq = (uint32_t)field_of(words, EDG_RECORD_SEQ_SHIFT, EDG_RECORD_SEQ_BITS);
  record->time = field_of(words, EDG_RECORD_TIME_SHIFT, EDG_RECORD_TIME_BITS);
}

/* the records a channel spilled in this capture, oldest first */
static record_t *records_read(int channel, size_t *count)
{
  trace_channel_t *state = &trace_channels[channel];
  size_t lines = state->spill_count;
  record_t *records = (record_t *)calloc(lines * EDG_RECORDS_PER_LINE + 1, sizeof(record_t));
  if (!records) exit(2);
  for (size_t n = 0; n < lines; n++) {
    uint32_t data[LINE_WORDS];
    int poison;
    model_line_read(model_pool_of(channel, model_log_first_line() + n), data, &poison);
    if (n < state->spill_words_size && state->spill_failed[n]) memcpy(data, state->spill_words[n], sizeof(data));
    for (unsigned i = 0; i < EDG_RECORDS_PER_LINE; i++)
      record_parse(data + i * EDG_RECORD_WORDS, &records[n * EDG_RECORDS_PER_LINE + i]);
  }
  *count = lines * EDG_RECORDS_PER_LINE;
  return records;
}

void edg_trace_dump(int channel, int most)
{
  size_t count;
  record_t *records = records_read(channel, &count);
  for (size_t i = 0; i < count && (int)i < most; i++)
    printf("channel %d record %zu: type %d cause %d host %d op %d tag %d line 0x%llx seq %u time 0x%012llx\n",
           channel, i, records[i].type, records[i].cause, records[i].host, records[i].op, records[i].tag,
           (unsigned long long)records[i].line, records[i].seq, (unsigned long long)records[i].time);
  free(records);
}

/* requests at the port */

static size_t first_sent_from(const sent_list_t *list, int64_t cycle)
{
  size_t low = 0, high = list->count;
  while (low < high) {
    size_t middle = (low + high) / 2;
    if (list->items[middle].cycle < cycle) low = middle + 1;
    else high = middle;
  }
  return low;
}

static sent_t *sent_at(int host, int64_t cycle)
{
  const sent_list_t *list = &sent[host];
  size_t index = first_sent_from(list, cycle);
  return index < list->count && list->items[index].cycle == cycle ? &list->items[index] : NULL;
}

/* triggers: the arrival cycle of the earliest request that fires each, -1 when none */
typedef struct {
  int cause;
  int64_t cycle;
} trigger_t;

static void trigger_add(trigger_t *triggers, int *count, int cause, int64_t cycle)
{
  triggers[*count].cause = cause;
  triggers[*count].cycle = cycle;
  (*count)++;
}

static int triggers_expected(int64_t now, trigger_t *triggers)
{
  int count = 0;
  int64_t arm = capture.arm_cycle;
  int enabled = capture.ctrl & (int)(EDG_TRACE_CTRL_HOST_TRIGGER_MASK | EDG_TRACE_CTRL_RANGE_TRIGGER_MASK |
                                     EDG_TRACE_CTRL_WINDOW_TRIGGER_MASK);
  if (capture.ctrl & (int)EDG_TRACE_CTRL_HOST_TRIGGER_MASK) {
    int64_t best = -1;
    for (int h = 0; h < model_hosts(); h++) {
      if (!(capture.host_mask >> h & 1)) continue;
      const sent_list_t *list = &sent[h];
      for (size_t i = first_sent_from(list, arm - 1); i < list->count; i++)
        if (list->items[i].status == EDG_ERR_NONE) {
          if (best < 0 || list->items[i].cycle + 1 < best) best = list->items[i].cycle + 1;
          break;
        }
    }
    if (best >= 0) trigger_add(triggers, &count, (int)EDG_TRIGGER_HOST, best);
  }
  if (capture.ctrl & (int)EDG_TRACE_CTRL_RANGE_TRIGGER_MASK) {
    int64_t best = -1;
    for (int h = 0; h < model_hosts(); h++) {
      const sent_list_t *list = &sent[h];
      for (size_t i = first_sent_from(list, arm - 1); i < list->count; i++) {
        const sent_t *item = &list->items[i];
        if (item->status == EDG_ERR_NONE && item->pool >= capture.range_base && item->pool <= capture.range_limit) {
          if (best < 0 || item->cycle + 1 < best) best = item->cycle + 1;
          break;
        }
      }
    }
    if (best >= 0) trigger_add(triggers, &count, (int)EDG_TRIGGER_RANGE, best);
  }
  if (capture.ctrl & (int)EDG_TRACE_CTRL_WINDOW_TRIGGER_MASK) {
    int64_t cycle = -1;
    if (in_window(time_at(arm))) cycle = arm;
    else if (capture.window_start != capture.window_end)
      cycle = arm + (int64_t)((capture.window_start - time_at(arm)) & TIME_MASK);
    if (cycle >= 0 && cycle <= now) trigger_add(triggers, &count, (int)EDG_TRIGGER_WINDOW, cycle);
  }
  if (!enabled) trigger_add(triggers, &count, (int)EDG_TRIGGER_IMMEDIATE, arm);
  return count;
}

/* the start record against the triggers; returns the cut cycle */
static int64_t start_check(const record_t *start, int64_t now)
{
  trigger_t triggers[4];
  int count = triggers_expected(now, triggers);
  int first = -1;
  for (int i = 0; i < count; i++)
    if (first < 0 || triggers[i].cycle < triggers[first].cycle) first = i;
  if (first < 0) {
    check_fail(now, "a start record of cause %d, but no trigger fired", start->cause);
    return cycle_of(start->time, capture.arm_cycle);
  }
  capture.global[GLOBAL_CAUSE] = triggers[first].cause;
  for (int i = 0; i < count; i++) {
    int earliest = i == first;
    int raced = triggers[i].cycle != triggers[first].cycle &&
                triggers[i].cycle - triggers[first].cycle <= TRIGGER_RACE_CYCLES;
    if ((earliest || raced) && start->cause == triggers[i].cause && start->time == time_at(triggers[i].cycle)) {
      capture.global[GLOBAL_CAUSE] = triggers[i].cause;
      return triggers[i].cycle;
    }
  }
  check_fail(now, "start record cause %d cut 0x%012llx, expected cause %d cut 0x%012llx (cycle %lld)", start->cause,
             (unsigned long long)start->time, triggers[first].cause,
             (unsigned long long)time_at(triggers[first].cycle), (long long)triggers[first].cycle);
  return cycle_of(start->time, capture.arm_cycle);
}

static int compare_u64(const void *a, const void *b)
{
  uint64_t x = *(const uint64_t *)a, y = *(const uint64_t *)b;
  return x < y ? -1 : x > y;
}

/*
 * The host commands at memory that a channel's records give, in order. A record on a plain extent gives one
 * command. A coherent commit and an eviction give the commands of the outcome table, applied in log order to a
 * filter that starts empty: a write-back (uid 0) before the commit's own access. A gap stands for as many commands
 * as it lost, which holds only for plain records.
 */
typedef struct {
  size_t record;
  int skip;
  int coherent;
  int check_uid;
  uint64_t pool;
  int write;
  uint64_t uid;
} expected_t;

typedef struct {
  uint64_t pool;
  int holders;
  int owner;
} walk_line_t;

static sent_t *record_request(const record_t *record, int64_t cut_cycle)
{
  if (record->op == (int)EDG_RECORD_OP_EVICT || record->host >= model_hosts()) return NULL;
  return sent_at(record->host, cycle_of(record->time, cut_cycle) - 1);
}

static expected_t *expected_build(int channel, const record_t *records, size_t count, int64_t cut_cycle,
                                  size_t *expected_count, size_t *eviction_commands, int64_t now)
{
  expected_t *list = (expected_t *)calloc(2 * count + 1, sizeof(expected_t));
  walk_line_t *lines = NULL;
  size_t line_count = 0, line_size = 0, n = 0;
  int gap_seen = 0, gap_reported = 0;
  if (!list) exit(2);
  *eviction_commands = 0;
  for (int h = 0; h < model_hosts(); h++)
    for (size_t i = 0; i < sent[h].count; i++) {
      sent[h].items[i].walked = 0;
      sent[h].items[i].walk_commands = 0;
    }
  for (size_t i = 1; i < count && records[i].type != (int)EDG_RECORD_STOP; i++) {
    const record_t *record = &records[i];
    if (record->type == (int)EDG_RECORD_GAP) {
      gap_seen = 1;
      list[n].record = i;
      list[n].skip = 1;
      list[n].uid = record->line;
      n++;
      continue;
    }
    if (record->type != (int)EDG_RECORD_COMMIT) continue;
    sent_t *request = record_request(record, cut_cycle);
    int eviction = record->op == (int)EDG_RECORD_OP_EVICT;
    size_t before = n;
    if (!eviction && !(request && request->coherent)) {
      list[n].record = i;
      list[n].pool = record->line;
      list[n].write = record->op != (int)EDG_OP_RD;
      list[n].uid = request ? request->uid : 0;
      list[n].check_uid = request != NULL;
      n++;
    } else {
      if (gap_seen && !gap_reported) {
        check_fail(now, "channel %d record %zu: a coherent commit after a gap, whose lost commits leave the line's "
                   "state unknown", channel, i);
        gap_reported = 1;
      }
      walk_line_t *line = NULL;
      for (size_t l = 0; l < line_count && !line; l++)
        if (lines[l].pool == record->line) line = &lines[l];
      if (!line) {
        if (line_count == line_size) lines = (walk_line_t *)grow(lines, &line_size, sizeof(walk_line_t));
        line = &lines[line_count++];
        line->pool = record->line;
        line->holders = 0;
        line->owner = -1;
      }
      int write_back, own_access;
      coherent_log_commands(&line->holders, &line->owner, eviction ? 0 : record->host, record->op, &write_back,
                            &own_access);
      if (write_back) {
        list[n].record = i;
        list[n].coherent = 1;
        list[n].pool = record->line;
        list[n].write = 1;
        list[n].uid = 0;
        list[n].check_uid = 1;
        n++;
      }
      if (own_access) {
        list[n].record = i;
        list[n].coherent = 1;
        list[n].pool = record->line;
        list[n].write = !op_reads(record->op);
        list[n].uid = list[n].write && request ? request->uid : 0;
        list[n].check_uid = list[n].write && request != NULL;
        n++;
      }
      if (eviction) *eviction_commands += n - before;
    }
    if (request) {
      request->walked = 1;
      request->walk_commands = (int)(n - before);
    }
  }
  free(lines);
  *expected_count = n;
  return list;
}

/* commands at and after the first logged one are exactly the post-cut requests of the channel */
static void post_cut_check(int channel, int64_t cut_cycle, size_t first, const expected_t *list, size_t listed,
                           int64_t now)
{
  trace_channel_t *state = &trace_channels[channel];
  size_t most = state->command_count - first + 1;
  size_t expected_most = state->command_count + listed + 1;
  for (int h = 0; h < model_hosts(); h++) expected_most += sent[h].count;
  uint64_t *expected_reads = (uint64_t *)calloc(expected_most, sizeof(uint64_t));
  uint64_t *seen_reads = (uint64_t *)calloc(most, sizeof(uint64_t));
  uint64_t *expected_writes = (uint64_t *)calloc(expected_most, sizeof(uint64_t));
  uint64_t *seen_writes = (uint64_t *)calloc(most, sizeof(uint64_t));
  size_t reads = 0, writes = 0, read_seen = 0, write_seen = 0;
  int printed = 0;
  if (!expected_reads || !seen_reads || !expected_writes || !seen_writes) exit(2);
  for (int h = 0; h < model_hosts(); h++) {
    const sent_list_t *list = &sent[h];
    for (size_t i = first_sent_from(list, cut_cycle - 1); i < list->count; i++) {
      const sent_t *item = &list->items[i];
      if (item->channel != channel || (item->coherent && item->walked)) continue;
      if (item->op == EDG_OP_RD) expected_reads[reads++] = item->pool;
      else expected_writes[writes++] = item->uid;
    }
  }
  for (size_t i = 0; i < listed; i++) {
    if (list[i].skip || !list[i].coherent) continue;
    if (list[i].write) expected_writes[writes++] = list[i].uid;
    else expected_reads[reads++] = list[i].pool;
  }
  for (size_t i = first; i < state->command_count; i++) {
    if (state->commands[i].write) seen_writes[write_seen++] = state->commands[i].uid;
    else seen_reads[read_seen++] = state->commands[i].pool;
  }
  qsort(expected_reads, reads, sizeof(uint64_t), compare_u64);
  qsort(seen_reads, read_seen, sizeof(uint64_t), compare_u64);
  qsort(expected_writes, writes, sizeof(uint64_t), compare_u64);
  qsort(seen_writes, write_seen, sizeof(uint64_t), compare_u64);
  for (size_t i = 0, j = 0; (i < reads || j < read_seen) && printed < PRINT_LIMIT;) {
    if (i < reads && j < read_seen && expected_reads[i] == seen_reads[j]) {
      i++;
      j++;
    } else if (j >= read_seen || (i < reads && expected_reads[i] < seen_reads[j])) {
      check_fail(now, "channel %d: post-cut read of pool line 0x%llx is not among the commands from the first logged one",
                 channel, (unsigned long long)expected_reads[i++]);
      printed++;
    } else {
      check_fail(now, "channel %d: read of pool line 0x%llx follows the first logged command but is not post-cut",
                 channel, (unsigned long long)seen_reads[j++]);
      printed++;
    }
  }
  for (size_t i = 0, j = 0; (i < writes || j < write_seen) && printed < PRINT_LIMIT;) {
    if (i < writes && j < write_seen && expected_writes[i] == seen_writes[j]) {
      i++;
      j++;
    } else if (j >= write_seen || (i < writes && expected_writes[i] < seen_writes[j])) {
      check_fail(now, "channel %d: post-cut write (request %llu) is not among the commands from the first logged one",
                 channel, (unsigned long long)expected_writes[i++]);
      printed++;
    } else {
      check_fail(now, "channel %d: write (request %llu) follows the first logged command but is not post-cut",
                 channel, (unsigned long long)seen_writes[j++]);
      printed++;
    }
  }
  free(expected_reads);
  free(seen_reads);
  free(expected_writes);
  free(seen_writes);
}

/* host commands at memory from the first logged one on: those of the records, and one for each plain post-cut
   request without a record */
static size_t post_cut_count(int channel, int64_t cut_cycle, size_t eviction_commands, int64_t now)
{
  size_t count = eviction_commands;
  int unplaced = 0;
  for (int h = 0; h < model_hosts(); h++) {
    const sent_list_t *list = &sent[h];
    for (size_t i = first_sent_from(list, cut_cycle - 1); i < list->count; i++) {
      const sent_t *item = &list->items[i];
      if (item->ambiguous && item->status == EDG_ERR_NONE)
        check_fail(now, "host %d request in cycle %lld raced an extent command, which the capture check cannot judge",
                   h, (long long)item->cycle);
      if (item->channel != channel) continue;
      if (item->walked) count += (size_t)item->walk_commands;
      else if (!item->coherent) count++;
      else if (unplaced++ == 0)
        check_fail(now, "channel %d: host %d coherent request in cycle %lld has no record, so its commands at memory "
                   "are not known", channel, h, (long long)item->cycle);
    }
  }
  return count;
}

/* the most ring lines held, from logged commands and spill writes at memory */
static int64_t ring_most(int channel, const int64_t *logged_cycles, size_t logged)
{
  trace_channel_t *state = &trace_channels[channel];
  int64_t records = 1, spills = 0, most = 0;
  size_t i = 0, j = 0;
  while (i < logged || j < state->spill_count) {
    if (j >= state->spill_count || (i < logged && logged_cycles[i] <= state->spill_cycles[j])) {
      records++;
      i++;
    } else {
      spills++;
      j++;
    }
    int64_t level = records / (int64_t)EDG_RECORDS_PER_LINE - spills;
    if (level > most) most = level;
  }
  return most;
}

static int zero_fields(const record_t *record)
{
  return record->cause == 0 && record->host == 0 && record->op == 0 && record->tag == 0 && record->line == 0 &&
         record->seq == 0 && record->time == 0;
}

/* each host's logged requests on the channel are a prefix of its post-cut requests there */
static void unlogged_report(int channel, int64_t cut_cycle, const record_t *records, size_t stop_index, int64_t now)
{
  int64_t last_arrival[EDG_MAX_HOSTS];
  int shown = 0;
  if ((capture.ctrl & (int)EDG_TRACE_CTRL_BEST_EFFORT_MASK) != 0) return;
  for (int h = 0; h < (int)EDG_MAX_HOSTS; h++) last_arrival[h] = -1;
  for (size_t i = 1; i < stop_index; i++)
    if (records[i].type == (int)EDG_RECORD_COMMIT && records[i].op != (int)EDG_RECORD_OP_EVICT &&
        records[i].host < model_hosts()) {
      int64_t arrival = cycle_of(records[i].time, cut_cycle);
      if (arrival > last_arrival[records[i].host]) last_arrival[records[i].host] = arrival;
    }
  for (int h = 0; h < model_hosts(); h++) {
    const sent_list_t *list = &sent[h];
    for (size_t i = first_sent_from(list, cut_cycle - 1); i < list->count; i++) {
      const sent_t *item = &list->items[i];
      if (item->channel != channel || item->logged || item->cycle + 1 > last_arrival[h]) continue;
      if (shown++ < 4)
        check_fail(now, "channel %d: host %d tag %d arrived in cycle %lld, %lld after the cut, before a logged request of its own, and has no record",
                   channel, h, item->tag, (long long)(item->cycle + 1), (long long)(item->cycle + 1 - cut_cycle));
      else
        check_errors++;
    }
  }
}

typedef struct {
  int64_t stop_cycle;
  uint64_t stop_time;
  int at_limit;
  int64_t limit_arrival;
  int64_t limit_issue;
} stop_view_t;

/* one channel's records from the start to the stop, against its commands at memory */
/* records that differ from the host commands at memory, read from the given command on */
static int command_differs(const axi_command_t *command, const expected_t *want)
{
  return command->pool != want->pool || command->write != want->write ||
         (want->write && want->check_uid && command->uid != want->uid);
}

static int64_t order_walk(int channel, const expected_t *list, size_t listed, size_t first)
{
  const trace_channel_t *state = &trace_channels[channel];
  int64_t mismatches = 0;
  size_t at = first;
  for (size_t i = 0; i < listed; i++) {
    if (list[i].skip) {
      at += list[i].uid < state->command_count - at ? list[i].uid : state->command_count - at;
      continue;
    }
    if (at >= state->command_count || command_differs(&state->commands[at], &list[i])) mismatches++;
    at++;
  }
  return mismatches;
}

static void channel_check(int channel, const record_t *records, size_t count, int64_t cut_cycle, stop_view_t *stop,
                          int expected_stop, int64_t now)
{
  trace_channel_t *state = &trace_channels[channel];
  int best_effort = (capture.ctrl & (int)EDG_TRACE_CTRL_BEST_EFFORT_MASK) != 0;
  size_t listed, eviction_commands;
  expected_t *list = expected_build(channel, records, count, cut_cycle, &listed, &eviction_commands, now);
  size_t next_listed = 0;
  size_t post_cut = post_cut_count(channel, cut_cycle, eviction_commands, now);
  size_t first = state->command_count >= post_cut ? state->command_count - post_cut : 0;
  size_t at = first;
  int64_t next_seq = -1;
  int64_t commits = 0, lost = 0, gaps = 0;
  int64_t order_errors = 0;
  int64_t *logged_cycles = (int64_t *)calloc(count + 1, sizeof(int64_t));
  size_t stop_index = count;
  if (!logged_cycles) exit(2);
  if (state->command_count < post_cut)
    check_fail(now, "channel %d has %zu host commands at memory, fewer than its %zu post-cut requests", channel,
               state->command_count, post_cut);

  /* a log shifted against memory by a few commands is reported once, then read at its own offset */
  if (order_walk(channel, list, listed, first) != 0)
    for (long shift = 1; shift <= 8; shift++) {
      long signs[2] = {shift, -shift};
      int found = 0;
      for (int k = 0; k < 2 && !found; k++) {
        long moved = (long)first + signs[k];
        if (moved < 0 || (size_t)moved >= state->command_count) continue;
        if (order_walk(channel, list, listed, (size_t)moved) == 0) {
          check_fail(now, "channel %d: the records match memory from command %ld, %ld from where the post-cut requests put the first logged one",
                     channel, moved, signs[k]);
          first = (size_t)moved;
          found = 1;
        }
      }
      if (found) break;
    }
  at = first;
  state->result[RESULT_FIRST_INDEX] = (int64_t)first;
  state->result[RESULT_POST_CUT] = (int64_t)post_cut;

  for (size_t i = 1; i < count; i++) {
    const record_t *record = &records[i];
    if (record->type == (int)EDG_RECORD_STOP) {
      stop_index = i;
      break;
    }
    while (next_listed < listed && list[next_listed].record < i) next_listed++;
    if (record->type == (int)EDG_RECORD_GAP) {
      gaps++;
      if (!best_effort) {
        check_fail(now, "channel %d record %zu: a gap record in lossless mode", channel, i);
      }
      if (record->cause || record->host || record->op || record->tag || record->line == 0) {
        check_fail(now, "channel %d record %zu: gap record with a non-zero reserved field or no lost record",
                   channel, i);
      }
      if (next_seq >= 0 && record->seq != (uint32_t)next_seq) {
        check_fail(now, "channel %d record %zu: gap from sequence number %u, expected %lld", channel, i,
                   record->seq, (long long)next_seq);
      }
      int64_t written = cycle_of(record->time, cut_cycle);
      if (written < cut_cycle || written > now) {
        check_fail(now, "channel %d record %zu: gap record written at cycle %lld, outside the capture", channel, i,
                   (long long)written);
      }
      next_seq = (int64_t)((record->seq + record->line) & SEQ_MASK);
      lost += (int64_t)record->line;
      if (record->line > state->command_count - at) {
        check_fail(now, "channel %d record %zu: a gap of %llu records, more than the commands memory saw after it",
                   channel, i, (unsigned long long)record->line);
        at = state->command_count;
      } else
        at += record->line;
      continue;
    }
    if (record->type != (int)EDG_RECORD_COMMIT) {
      check_fail(now, "channel %d record %zu: type %d between the start and the stop record", channel, i,
                 record->type);
      continue;
    }

    /* commit: consecutive numbers, the request it names, the command at memory */
    if (next_seq < 0 && ((record->seq - records[0].seq) & SEQ_MASK) >= SEQ_HALF) {
      check_fail(now, "channel %d: first commit record has sequence number %u, before the start record's %u",
                 channel, record->seq, records[0].seq);
    } else if (next_seq >= 0 && record->seq != (uint32_t)next_seq) {
      check_fail(now, "channel %d record %zu: sequence number %u, expected %lld", channel, i, record->seq,
                 (long long)next_seq);
    }
    next_seq = (int64_t)((record->seq + 1) & SEQ_MASK);
    commits++;
    if (record->time < records[0].time) state->result[RESULT_WRAPPED]++;
    int64_t arrival = cycle_of(record->time, cut_cycle);
    int eviction = record->op == (int)EDG_RECORD_OP_EVICT;
    sent_t *request = record_request(record, cut_cycle);
    if (eviction) {
      if (record->host || record->tag || record->cause > (int)EDG_RECORD_POISON_EVICTION)
        check_fail(now, "channel %d record %zu: eviction record with host %d tag %d kind %d", channel, i,
                   record->host, record->tag, record->cause);
      else if (record->cause == (int)EDG_RECORD_POISON_EVICTION && (first_down < 0 || first_down > arrival))
        check_fail(now, "channel %d record %zu: a poison eviction picked in cycle %lld, and no host had gone fatal",
                   channel, i, (long long)arrival);
      if (arrival < cut_cycle || arrival > now)
        check_fail(now, "channel %d record %zu: eviction picked in cycle %lld, outside the capture", channel, i,
                   (long long)arrival);
    } else if (record->cause != 0) {
      check_fail(now, "channel %d record %zu: commit record with reserved field %d", channel, i, record->cause);
    }
    if (eviction)
      ;
    else if (!request || request->tag != record->tag) {
      check_fail(now, "channel %d record %zu names host %d tag %d arriving in cycle %lld, which no request matches",
                 channel, i, record->host, record->tag, (long long)arrival);
    } else {
      if (request->op != record->op || request->pool != record->line || request->channel != channel) {
        check_fail(now, "channel %d record %zu: opcode %d line 0x%llx, the request has opcode %d line 0x%llx",
                   channel, i, record->op, (unsigned long long)record->line, request->op,
                   (unsigned long long)request->pool);
      }
      if (request->logged++) {
        check_fail(now, "channel %d record %zu: host %d request logged twice", channel, i, record->host);
      }
      if (arrival < cut_cycle) {
        check_fail(now, "channel %d record %zu: request arrived in cycle %lld, before the cut", channel, i,
                   (long long)arrival);
      }
    }

    /* the commands that the record gives, against memory; a record without any takes the last command's cycle */
    int64_t issued = at > first && at - 1 < state->command_count ? state->commands[at - 1].cycle : cut_cycle;
    for (; next_listed < listed && list[next_listed].record == i; next_listed++) {
      const expected_t *want = &list[next_listed];
      if (at >= state->command_count) {
        check_fail(now, "channel %d record %zu: no host command at memory is left for it (index %zu)", channel, i,
                   at);
        at++;
        continue;
      }
      const axi_command_t *command = &state->commands[at];
      if (command_differs(command, want)) {
        if (order_errors++ >= 2) check_errors++;
        else check_fail(now, "channel %d record %zu (opcode %d line 0x%llx) differs from memory command %zu, %s of 0x%llx in cycle %lld, where %s of 0x%llx%s was expected",
                   channel, i, record->op, (unsigned long long)record->line, at, command->write ? "AW" : "AR",
                   (unsigned long long)command->pool, (long long)command->cycle, want->write ? "AW" : "AR",
                   (unsigned long long)want->pool, want->write && want->uid == 0 ? " (write-back)" : "");
      }
      issued = command->cycle;
      at++;
    }
    logged_cycles[commits - 1] = issued;
    if (capture.record_limit != 0 && commits == (int64_t)capture.record_limit) {
      stop->limit_arrival = arrival;
      stop->limit_issue = logged_cycles[commits - 1];
    }
  }

  if (order_errors > 2)
    check_fail(now, "channel %d: %lld commit records in all differ from the memory order", channel,
               (long long)order_errors);
  unlogged_report(channel, cut_cycle, records, stop_index, now);

  /* stop record, then padding to the end of the line */
  if (stop_index >= count) {
    check_fail(now, "channel %d: no stop record among %zu records", channel, count);
    free(logged_cycles);
    free(list);
    return;
  }
  const record_t *stop_record = &records[stop_index];
  if (stop_record->cause != expected_stop)
    check_fail(now, "channel %d: stop record cause %d, expected %d", channel, stop_record->cause, expected_stop);
  if (stop_record->host || stop_record->op || stop_record->tag || stop_record->line)
    check_fail(now, "channel %d: stop record with a non-zero host, opcode, tag or line", channel);
  if (stop->stop_cycle < 0) {
    stop->stop_time = stop_record->time;
    stop->stop_cycle = cycle_of(stop_record->time, cut_cycle);
  } else if (stop_record->time != stop->stop_time)
    check_fail(now, "channel %d: stop time 0x%012llx differs from channel 0's 0x%012llx", channel,
               (unsigned long long)stop_record->time, (unsigned long long)stop->stop_time);
  int at_limit = capture.record_limit != 0 && commits == (int64_t)capture.record_limit;
  if (capture.record_limit != 0 && commits > (int64_t)capture.record_limit)
    check_fail(now, "channel %d logged %lld commit records, over the limit of %u", channel, (long long)commits,
               capture.record_limit);
  if (at_limit) stop->at_limit = 1;
  if (next_seq >= 0 && !at_limit && stop_record->seq != (uint32_t)next_seq)
    check_fail(now, "channel %d: stop record sequence number %u, the next commit would take %lld", channel,
               stop_record->seq, (long long)next_seq);
  if (next_seq >= 0 && at_limit && ((stop_record->seq - (uint32_t)next_seq) & SEQ_MASK) >= SEQ_HALF)
    check_fail(now, "channel %d: stop record sequence number %u is before the last commit record's end %lld",
               channel, stop_record->seq, (long long)next_seq);
  for (size_t i = stop_index + 1; i < count; i++)
    if (records[i].type != (int)EDG_RECORD_PAD || !zero_fields(&records[i])) {
      check_fail(now, "channel %d record %zu after the stop record is type %d, not clean padding", channel, i,
                 records[i].type);
      break;
    }
  if (stop_index / EDG_RECORDS_PER_LINE + 1 != count / EDG_RECORDS_PER_LINE)
    check_fail(now, "channel %d spilled %zu lines, its stop record is record %zu", channel,
               count / EDG_RECORDS_PER_LINE, stop_index);

  /* the first command after the log was committed after the stop */
  if (at < state->command_count && !at_limit && state->commands[at].cycle <= stop->stop_cycle)
    check_fail(now, "channel %d: post-cut command %zu at memory in cycle %lld precedes the stop but has no record",
               channel, at, (long long)state->commands[at].cycle);
  if (at > state->command_count)
    check_fail(now, "channel %d: the records account for %zu commands, memory saw %zu from the first logged", channel,
               at - first, state->command_count - first);
  post_cut_check(channel, cut_cycle, first, list, listed, now);

  /* counters */
  if (!state->counters_read) check_fail(now, "channel %d: trace counters not read before the check", channel);
  else {
    if (state->records_reg != commits)
      check_fail(now, "channel %d TRACE_RECORDS %lld, the log holds %lld commit records", channel,
                 (long long)state->records_reg, (long long)commits);
    if (state->dropped_reg != lost)
      check_fail(now, "channel %d TRACE_DROPPED %lld, the gap records count %lld", channel,
                 (long long)state->dropped_reg, (long long)lost);
    if (state->spilled_reg != (int64_t)state->spill_count)
      check_fail(now, "channel %d TRACE_SPILLED %lld, memory saw %zu spill writes", channel,
                 (long long)state->spilled_reg, state->spill_count);
  }
  state->result[RESULT_COMMITS] = commits;
  state->result[RESULT_LOST] = lost;
  state->result[RESULT_GAPS] = gaps;
  state->result[RESULT_LINES] = (int64_t)state->spill_count;
  state->result[RESULT_RING_MOST] = ring_most(channel, logged_cycles, (size_t)commits);
  free(logged_cycles);
  free(list);
}

/* The whole capture, once TRACE_STATUS.stopped was seen and every host is idle. Returns the errors found. */
int edg_trace_check(int expect_start, int expected_stop, int64_t now)
{
  size_t counts[EDG_MAX_CHANNELS];
  record_t *records[EDG_MAX_CHANNELS];
  stop_view_t stop = {-1, 0, 0, -1, -1};
  int64_t any_lost = 0;
  check_errors = 0;
  check_prints = 0;
  if (!capture.armed) {
    check_fail(now, "no capture was armed");
    return check_errors;
  }
  if (!capture.stopped_seen) check_fail(now, "checked before TRACE_STATUS.stopped was seen");
  if (capture.status_cause != expected_stop)
    check_fail(now, "TRACE_STATUS.stop_cause %d, expected %d", capture.status_cause, expected_stop);

  if (!expect_start) {
    for (int c = 0; c < model_channels(); c++) {
      trace_channel_t *state = &trace_channels[c];
      if (state->spill_count != 0)
        check_fail(now, "channel %d spilled %zu lines of a capture that never started", c, state->spill_count);
      if (state->counters_read && (state->records_reg || state->dropped_reg || state->spilled_reg))
        check_fail(now, "channel %d trace counters %lld records, %lld spilled, after an arm that never started", c,
                   (long long)state->records_reg, (long long)state->spilled_reg);
    }
    return check_errors;
  }

  for (int c = 0; c < model_channels(); c++) {
    records[c] = records_read(c, &counts[c]);
    if (counts[c] == 0) check_fail(now, "channel %d spilled no line", c);
  }
  int64_t cut_cycle = -1;
  for (int c = 0; c < model_channels(); c++) {
    if (counts[c] == 0) continue;
    const record_t *start = &records[c][0];
    if (start->type != (int)EDG_RECORD_START || start->host || start->op || start->tag || start->line) {
      check_fail(now, "channel %d: first record is type %d, not a clean start record", c, start->type);
      continue;
    }
    if (cut_cycle < 0) cut_cycle = start_check(start, now);
    else if (start->time != time_at(cut_cycle) || start->cause != capture.global[GLOBAL_CAUSE])
      check_fail(now, "channel %d: start record cause %d cut 0x%012llx differs from channel 0's", c, start->cause,
                 (unsigned long long)start->time);
  }
  if (cut_cycle < 0) {
    for (int c = 0; c < model_channels(); c++) free(records[c]);
    return check_errors;
  }
  capture.global[GLOBAL_CUT_CYCLE] = cut_cycle;
  for (int c = 0; c < model_channels(); c++) {
    if (counts[c] != 0) channel_check(c, records[c], counts[c], cut_cycle, &stop, expected_stop, now);
    any_lost += trace_channels[c].result[RESULT_LOST];
    free(records[c]);
  }

  /* the stop in its cycle */
  if (stop.stop_cycle >= 0) {
    int64_t cause_cycle = -1;
    if (expected_stop == (int)EDG_STOP_COMMAND) cause_cycle = capture.stop_command_cycle;
    else if (expected_stop == (int)EDG_STOP_WINDOW)
      cause_cycle = cut_cycle + (int64_t)((capture.window_end - time_at(cut_cycle)) & TIME_MASK);
    capture.global[GLOBAL_STOP_CYCLE] = stop.stop_cycle;
    if (expected_stop == (int)EDG_STOP_LIMIT && !stop.at_limit)
      check_fail(now, "the stop cause is the record limit, but no channel holds %u commit records",
                 capture.record_limit);

    /* the last logged commit is granted at least five cycles after its arrival and issued after that */
    if (expected_stop == (int)EDG_STOP_LIMIT && stop.at_limit &&
        (stop.stop_cycle < stop.limit_arrival + 5 || stop.stop_cycle > stop.limit_issue + CAUSE_DELAY_MOST))
      check_fail(now, "stop in cycle %lld, the limit's last commit arrived in cycle %lld and issued in cycle %lld",
                 (long long)stop.stop_cycle, (long long)stop.limit_arrival, (long long)stop.limit_issue);
    if (cause_cycle >= 0) {
      for (int c = 0; c < model_channels(); c++) trace_channels[c].result[RESULT_STOP_DELAY] = stop.stop_cycle - cause_cycle;
      if (stop.stop_cycle < cause_cycle || stop.stop_cycle > cause_cycle + CAUSE_DELAY_MOST)
        check_fail(now, "stop record time is cycle %lld, its cause came in cycle %lld", (long long)stop.stop_cycle,
                   (long long)cause_cycle);
    }
  }
  if (capture.status_lost != (any_lost != 0))
    check_fail(now, "TRACE_STATUS.lost is %d with %lld records dropped", capture.status_lost, (long long)any_lost);
  return check_errors;
}

int64_t edg_trace_result(int channel, int which)
{
  if (channel < 0) return which >= 0 && which < GLOBAL_COUNT ? capture.global[which] : 0;
  if (channel >= (int)EDG_MAX_CHANNELS || which < 0 || which >= RESULT_COUNT) return 0;
  return trace_channels[channel].result[which];
}

/* damage: cleared when a capture starts, set by failed spill writes of that capture, kept by an arm that never
   starts, cleared by reset */

static void damage_push(int channel, int64_t cycle, int valid, uint64_t line)
{
  damage_list_t *list = &damage[channel];
  if (list->count && list->changes[list->count - 1].valid == valid &&
      (!valid || list->changes[list->count - 1].line == line))
    return;
  if (list->count == list->size)
    list->changes = (damage_change_t *)grow(list->changes, &list->size, sizeof(damage_change_t));
  list->changes[list->count].cycle = cycle;
  list->changes[list->count].valid = valid;
  list->changes[list->count].line = line;
  list->count++;
}

int trace_damage_at(int channel, int64_t cycle, uint64_t *line)
{
  const damage_list_t *list = &damage[channel];
  *line = 0;
  for (size_t i = list->count; i-- > 0;)
    if (list->changes[i].cycle <= cycle) {
      *line = list->changes[i].valid ? list->changes[i].line : 0;
      return list->changes[i].valid;
    }
  return 0;
}

static int damage_any_at(int64_t cycle)
{
  uint64_t line;
  for (int c = 0; c < model_channels(); c++)
    if (trace_damage_at(c, cycle, &line)) return 1;
  return 0;
}

/* the start of the armed capture, once a trigger has fired before any stop command */
static void start_resolve(int64_t now)
{
  trigger_t triggers[4];
  int64_t first = -1;
  if (!capture.armed || capture.start_known) return;
  int count = triggers_expected(now, triggers);
  for (int i = 0; i < count; i++)
    if (first < 0 || triggers[i].cycle < first) first = triggers[i].cycle;
  if (first < 0 || first > now) return;
  if (capture.stop_command_cycle >= 0 && first >= capture.stop_command_cycle) return;
  capture.start_known = 1;
  capture.start_cycle = first;
  for (int c = 0; c < model_channels(); c++) damage_push(c, capture.start_cycle, 0, 0);
}

static void damage_words(int valid, uint64_t line, uint32_t *low, uint32_t *high)
{
  *low = valid ? EDG_FIELD_SET((uint32_t)line, EDG_TRACE_DAMAGED_LO) : 0;
  *high = valid ? EDG_FIELD_SET((uint32_t)(line >> 32), EDG_TRACE_DAMAGED_HI) | EDG_TRACE_DAMAGED_VALID_MASK : 0;
}

/* TRACE_DAMAGED_LO and _HI of a channel as read in the given cycles; returns 1 on a mismatch */
int edg_trace_damage_seen(int channel, int low, int64_t low_cycle, int high, int64_t high_cycle)
{
  uint32_t expected_low[2], expected_high[2], unused;
  uint64_t line;
  start_resolve(high_cycle);
  for (int k = 0; k < 2; k++) {
    int64_t late = k ? DAMAGE_LATE_CYCLES : 0;
    int valid = trace_damage_at(channel, low_cycle - late, &line);
    damage_words(valid, line, &expected_low[k], &unused);
    valid = trace_damage_at(channel, high_cycle - late, &line);
    damage_words(valid, line, &unused, &expected_high[k]);
  }
  if (((uint32_t)low == expected_low[0] || (uint32_t)low == expected_low[1]) &&
      ((uint32_t)high == expected_high[0] || (uint32_t)high == expected_high[1]))
    return 0;
  model_fail(high_cycle, "capture: channel %d TRACE_DAMAGED_LO 0x%08x HI 0x%08x, expected 0x%08x 0x%08x", channel,
             (uint32_t)low, (uint32_t)high, expected_low[0], expected_high[0]);
  return 1;
}

/* the damaged region line of a channel now, -1 when it holds none */
int64_t edg_trace_damaged_line(int channel, int64_t now)
{
  uint64_t line;
  start_resolve(now);
  return trace_damage_at(channel, now, &line) ? (int64_t)line : -1;
}

/* the AXI address of region line n of any channel */
int64_t edg_log_address(int64_t line)
{
  return (int64_t)((model_log_first_line() + (uint64_t)line) << EDG_LINE_SHIFT);
}

/* the data a spill write carried, whether memory took it or not; returns 0 if the line was not spilled */
int edg_trace_spilled_line(int channel, int64_t line, svBitVecVal *data)
{
  trace_channel_t *state = &trace_channels[channel];
  if (line < 0 || (size_t)line >= state->spill_count || (size_t)line >= state->spill_words_size) return 0;
  for (int i = 0; i < LINE_WORDS; i++) data[i] = state->spill_words[line][i];
  return 1;
}

/* spill writes of the current capture, and the cycle of the last spill B */
int64_t edg_trace_spill_count(int channel) { return (int64_t)trace_channels[channel].spill_count; }

int64_t edg_trace_last_spill_done(int channel) { return trace_channels[channel].last_done; }

#ifdef __cplusplus
}
#endif
