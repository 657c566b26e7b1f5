#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "edg_regs.h"
#include "edg_trace_model.h"

/* some simulators build this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

#define LINE_WORDS 16

/* a log without a stop record is not followed past this many lines */
#define WALK_LINES_MOST (1 << 20)

enum { OUTCOME_DONE = 0, OUTCOME_DIVERGED = 1 };

typedef struct {
  int64_t length;
  int damaged;
  uint64_t damaged_line;
  unsigned char *failed;
  size_t failed_size;
  int outcome;
  int cause;
  int64_t commits;
  int64_t line;
  uint32_t seq;
} replay_channel_t;

static replay_channel_t replay[EDG_MAX_CHANNELS];
static int replay_started;
static int diverging_channel = -1;

int edg_log_reserve_reset(int trackers) { return (int)EDG_LOG_RESERVE_RESET(trackers); }

int edg_trace_urgent_reset(int records) { return (int)EDG_TRACE_URGENT_RESET(records); }

int edg_trace_ring_lines(int records) { return (int)EDG_TRACE_RING_LINES(records); }

/* entries one host may take on a channel under the reset TRACKER, LOG_RESERVE and EVICT_RESERVE
   values of a build with the filter */
int edg_tracker_host_most(int trackers, int hosts)
{
  int reserve = (int)EDG_HOST_TRACKER_RESERVE_RESET(trackers, hosts);
  int cap = (int)EDG_HOST_TRACKER_CAP_RESET(trackers);
  int shared = trackers - hosts * reserve - (int)EDG_LOG_RESERVE_RESET(trackers) -
               (int)EDG_EVICT_RESERVE_RESET(trackers, hosts);
  int most;
  if (shared < 0) shared = 0;
  most = reserve + shared;
  return most < cap ? most : cap;
}

static uint64_t bits_of(const uint32_t *words, unsigned shift, unsigned bits)
{
  uint64_t value = 0;
  for (unsigned b = 0; b < bits; b++) {
    unsigned at = shift + b;
    value |= (uint64_t)(words[at / 32] >> (at % 32) & 1u) << b;
  }
  return value;
}

static void bits_put(uint32_t *words, unsigned shift, unsigned bits, uint64_t value)
{
  for (unsigned b = 0; b < bits; b++) {
    unsigned at = shift + b;
    if (value >> b & 1) words[at / 32] |= 1u << (at % 32);
  }
}

static int64_t region_line_of(uint64_t channel_line)
{
  uint64_t first = model_log_first_line();
  return channel_line >= first ? (int64_t)(channel_line - first) : -1;
}

void edg_replay_length(int channel, int64_t length) { replay[channel].length = length & 0xFFFFFFFFll; }

/* a start that was taken: failed reads of earlier replays are forgotten, the damaged line is read */
void edg_replay_begin(int64_t cycle)
{
  for (int c = 0; c < (int)EDG_MAX_CHANNELS; c++) {
    replay_channel_t *state = &replay[c];
    if (state->failed) memset(state->failed, 0, state->failed_size);
    state->damaged = c < model_channels() ? trace_damage_at(c, cycle, &state->damaged_line) : 0;
  }
  replay_started = 1;
  diverging_channel = -1;
}

/* a log read answered with an error or with poison marks the ring line it fills */
void trace_note_log_answer(int channel, uint64_t channel_line, int resp, int user, int64_t cycle)
{
  replay_channel_t *state = &replay[channel];
  int64_t line = region_line_of(channel_line);
  (void)cycle;
  if (line < 0) return;
  if (resp != (int)EDG_AXI_RESP_SLVERR && resp != (int)EDG_AXI_RESP_DECERR && !user) return;
  if ((size_t)line >= state->failed_size) {
    size_t old = state->failed_size;
    size_t next = old ? old : 1024;
    while (next <= (size_t)line) next *= 2;
    state->failed = (unsigned char *)realloc(state->failed, next);
    if (!state->failed) {
      fprintf(stderr, "replay model: out of memory\n");
      exit(2);
    }
    memset(state->failed + old, 0, next - old);
    state->failed_size = next;
  }
  state->failed[line] = 1;
}

void replay_note_reset(int64_t cycle)
{
  (void)cycle;
  for (int c = 0; c < (int)EDG_MAX_CHANNELS; c++) {
    if (replay[c].failed) memset(replay[c].failed, 0, replay[c].failed_size);
    replay[c].length = 0;
    replay[c].damaged = 0;
  }
  replay_started = 0;
  diverging_channel = -1;
}

/* a line is marked when its read failed, when it is the damaged line, or when an armed fault will fail its read */
static int marked(int channel, uint64_t line)
{
  const replay_channel_t *state = &replay[channel];
  if (line < state->failed_size && state->failed[line]) return 1;
  if (state->damaged && line == state->damaged_line) return 1;
  return model_fault_fails_read(channel, model_log_first_line() + line);
}

/* one channel's replay, record by record, from the region as memory holds it */
static void walk(int channel)
{
  replay_channel_t *state = &replay[channel];
  state->outcome = OUTCOME_DONE;
  state->cause = 0;
  state->commits = 0;
  state->line = -1;
  state->seq = 0;
  if (state->length == 0) return;
  for (uint64_t n = 0; n < WALK_LINES_MOST; n++) {
    uint32_t data[LINE_WORDS];
    int poison;
    if (marked(channel, n)) {
      state->outcome = OUTCOME_DIVERGED;
      state->cause = (int)EDG_DIVERGE_LOG_ERROR;
      state->line = (int64_t)n;
      return;
    }
    model_line_read(model_pool_of(channel, model_log_first_line() + n), data, &poison);
    for (unsigned i = 0; i < EDG_RECORDS_PER_LINE; i++) {
      const uint32_t *record = data + i * EDG_RECORD_WORDS;
      int type = (int)bits_of(record, EDG_RECORD_TYPE_SHIFT, EDG_RECORD_TYPE_BITS);
      if (type == (int)EDG_RECORD_PAD || type == (int)EDG_RECORD_START) continue;
      if (type == (int)EDG_RECORD_STOP) return;
      if (type == (int)EDG_RECORD_COMMIT) {
        if (++state->commits == state->length) return;
        continue;
      }
      state->outcome = OUTCOME_DIVERGED;
      state->cause = (int)EDG_DIVERGE_GAP;
      state->line = (int64_t)n;
      state->seq = (uint32_t)bits_of(record, EDG_RECORD_SEQ_SHIFT, EDG_RECORD_SEQ_BITS);
      return;
    }
  }
  model_fail(-1, "replay model: channel %d log has no end within %d lines", channel, WALK_LINES_MOST);
}

/* The channel expected to diverge, -1 when every channel is done and -2 when several diverge, whose order timing
   decides. Call it while no read of the region is outstanding, so every failed answer is known. */
int edg_replay_predict(int64_t now)
{
  int diverging = 0;
  (void)now;
  if (!replay_started) model_fail(now, "replay model: asked for a prediction before any start");
  diverging_channel = -1;
  for (int c = 0; c < model_channels(); c++) {
    walk(c);
    if (replay[c].outcome != OUTCOME_DIVERGED) continue;
    diverging++;
    if (diverging_channel < 0) diverging_channel = c;
  }
  return diverging > 1 ? -2 : diverging_channel;
}

/* commit records a channel replays before it is done or diverges */
int64_t edg_replay_commits(int channel) { return replay[channel].commits; }

/* region line of the divergence, -1 for a channel that is done */
int64_t edg_replay_line(int channel) { return replay[channel].outcome == OUTCOME_DIVERGED ? replay[channel].line : -1; }

/* the divergence record of the diverging channel, all zero when there is none */
void edg_replay_record(svBitVecVal *record)
{
  uint32_t words[EDG_REPLAY_DIV_WORDS] = {0};
  if (diverging_channel >= 0) {
    const replay_channel_t *state = &replay[diverging_channel];
    bits_put(words, EDG_DIVERGE_TYPE_SHIFT, EDG_DIVERGE_TYPE_BITS, EDG_RECORD_DIVERGE);
    bits_put(words, EDG_DIVERGE_CAUSE_SHIFT, EDG_DIVERGE_CAUSE_BITS, (uint64_t)state->cause);
    bits_put(words, EDG_DIVERGE_CHANNEL_SHIFT, EDG_DIVERGE_CHANNEL_BITS, (uint64_t)diverging_channel);
    if (state->cause == (int)EDG_DIVERGE_GAP) bits_put(words, EDG_DIVERGE_SEQ_SHIFT, EDG_DIVERGE_SEQ_BITS, state->seq);
    if (state->cause == (int)EDG_DIVERGE_LOG_ERROR)
      bits_put(words, EDG_DIVERGE_EXPECTED_LINE_SHIFT, EDG_DIVERGE_EXPECTED_LINE_BITS, (uint64_t)state->line);
  }
  for (unsigned i = 0; i < EDG_REPLAY_DIV_WORDS; i++) record[i] = words[i];
}

#ifdef __cplusplus
}
#endif
