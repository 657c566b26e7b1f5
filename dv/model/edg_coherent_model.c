#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"
#include "edg_regs.h"
#include "edg_trace_model.h"
#include "edg_coherent_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define LINE_WORDS 16
#define ENTRIES 256
#define MAX_WAYS 8
#define MAX_SETS 1024
#define EXPECTED_MAX 4096
#define VICTIMS_MAX 4096
#define COHERENT_LINES (1u << 14)

/* filter state of one pool line */
typedef struct coherent_line {
  uint64_t pool;
  int holders;
  int owner;
  int in_set;
  int in_buffer;
  int evict_holders;
  struct coherent_line *next;
} coherent_line_t;

/* a data answer waiting for its write-back, or a write-back that failed; a commit's failed
   write-back stays poisoned after its poison write until the commit's own access takes its code */
typedef struct {
  int valid;
  uint64_t pool;
  uint32_t data[LINE_WORDS];
  int poison;
  int written;
  int failed;
  int failed_resp;
  int poisoned;
  int eviction;
  int64_t cycle;
} owner_data_t;

typedef struct {
  int host;
  uint64_t pool;
  int kind;
} expected_snoop_t;

typedef struct {
  int sets;
  int ways;
  coherent_line_t *way[MAX_SETS][MAX_WAYS];
  int pointer[MAX_SETS];
  coherent_line_t *victims[VICTIMS_MAX];
  int victim_count;
  uint64_t lookups, hits, victims_made, snoops, data_answers, commits, answered;
} filter_t;

static coherent_line_t *lines[COHERENT_LINES];
static filter_t filters[EDG_MAX_CHANNELS];
static owner_data_t owner_data[EDG_MAX_CHANNELS][ENTRIES];
static expected_snoop_t expected[EXPECTED_MAX];
static int expected_count;
static int ordered;

/* commits of a race whose order the test settles later, and the snoops seen meanwhile */
#define HELD_MAX 16
typedef struct {
  int host;
  int op;
  uint64_t pool;
  int channel;
  int64_t cycle;
} held_commit_t;
typedef struct {
  int host;
  int opcode;
  uint64_t pool;
  int64_t cycle;
} held_snoop_t;
static int holding;
static held_commit_t held_commits[HELD_MAX];
static int held_commit_count;
static held_snoop_t held_snoops[HELD_MAX];
static int held_snoop_count;
static uint64_t hits_below[EDG_MAX_CHANNELS];
static uint64_t hits_above[EDG_MAX_CHANNELS];
static int filter_sets = 1024;
static int filter_ways = 8;

/* lines that a host owned, or was about to own, when it went fatal, each allowed one poison write */
#define LOST_MAX 4096
static uint64_t lost_pool[LOST_MAX];
static int lost_used[LOST_MAX];
static int lost_count;
static uint64_t poison_writes[EDG_MAX_CHANNELS];

static int lost_find(uint64_t pool)
{
  for (int i = 0; i < lost_count; i++)
    if (lost_pool[i] == pool && !lost_used[i]) return i;
  return -1;
}

void edg_model_lost_line(int host, int64_t host_line)
{
  int64_t pool = edg_model_pool_line(host, host_line);
  if (pool < 0 || lost_count == LOST_MAX || lost_find((uint64_t)pool) >= 0) return;
  lost_pool[lost_count] = (uint64_t)pool;
  lost_used[lost_count] = 0;
  lost_count++;
}

int64_t edg_model_poison_writes(int channel) { return (int64_t)poison_writes[channel]; }


/*
 * Commit order derived from the ports, for tests whose commits overlap. Each line keeps its commits in port
 * order and, per host, the responses and snoops that the host received for it. A host's commits on one line
 * leave its channel queue in port order, a commit is made at least DERIVE_PORT_TO_COMMIT cycles after its request
 * was at the port and before its response and its snoops leave, commits of one channel take distinct cycles, and
 * each host sees its responses and snoops of the line in commit order. Any order that meets these rules and the
 * outcome table is accepted.
 */
#define DERIVE_PORT_TO_COMMIT 6
#define DERIVE_LINES (1u << 10)

/* The table of seen states is kept at most half full, so it has twice as many slots as states. */
#define DERIVE_STATES_MOST (1 << 22)
#define DERIVE_SLOTS (2 * DERIVE_STATES_MOST)

typedef enum { DERIVE_NONE, DERIVE_FOUND, DERIVE_GAVE_UP } derive_result_t;

typedef struct {
  int host;
  int op;
  int tag;
  int64_t sent;
  int64_t answered;
} derive_commit_t;

typedef struct {
  int opcode;
  int commit;
  int snoop_id;
  int64_t cycle;
} derive_event_t;

typedef struct derive_line {
  uint64_t pool;
  derive_commit_t *commits;
  int commit_count;
  int commit_size;
  derive_event_t *events[EDG_MAX_HOSTS];
  int event_count[EDG_MAX_HOSTS];
  int event_size[EDG_MAX_HOSTS];
  struct derive_line *next;
} derive_line_t;

static int deriving;
static int derive_checked;
static int derive_states;
static derive_line_t *derive_lines[DERIVE_LINES];
static derive_line_t *derive_tag_line[EDG_MAX_HOSTS][256];
static int derive_tag_commit[EDG_MAX_HOSTS][256];

/* outstanding snoops per host, by snoop ID */
static int snoop_out[EDG_MAX_HOSTS][1 << EDG_SNOOP_ID_BITS];
static uint64_t snoop_pool[EDG_MAX_HOSTS][1 << EDG_SNOOP_ID_BITS];
static int snoop_eviction[EDG_MAX_HOSTS][1 << EDG_SNOOP_ID_BITS];

static coherent_line_t *line_find(uint64_t pool, int create)
{
  uint32_t bucket = (uint32_t)((pool * 0x9E3779B97F4A7C15ull) >> 50) & (COHERENT_LINES - 1);
  for (coherent_line_t *line = lines[bucket]; line; line = line->next)
    if (line->pool == pool) return line;
  if (!create) return NULL;
  coherent_line_t *line = (coherent_line_t *)calloc(1, sizeof(coherent_line_t));
  if (!line) {
    fprintf(stderr, "edg_coherent_model: out of memory\n");
    exit(1);
  }
  line->pool = pool;
  line->owner = -1;
  line->next = lines[bucket];
  lines[bucket] = line;
  return line;
}

/* filter size of the build, and whether the test keeps conflicting commits apart so that the model knows their order */
void edg_model_coherent_build(int sets, int ways)
{
  filter_sets = sets > MAX_SETS ? MAX_SETS : sets;
  filter_ways = ways > MAX_WAYS ? MAX_WAYS : ways;
  for (int c = 0; c < (int)EDG_MAX_CHANNELS; c++) {
    filters[c].sets = filter_sets;
    filters[c].ways = filter_ways;
  }
}

void edg_model_coherent_ordered(int on) { ordered = on; }

static void expect_snoop(int host, uint64_t pool, int kind)
{
  if (expected_count == EXPECTED_MAX) {
    model_fail(-1, "coherent model: too many expected snoops");
    return;
  }
  expected[expected_count].host = host;
  expected[expected_count].pool = pool;
  expected[expected_count].kind = kind;
  expected_count++;
}

static void expected_remove(int index)
{
  memmove(&expected[index], &expected[index + 1], (size_t)(expected_count - index - 1) * sizeof(expected_snoop_t));
  expected_count--;
}

/* the set of a line is the low bits of its channel line */
static int set_of(uint64_t pool)
{
  uint64_t channel_line = pool >> model_channel_bits();
  return (int)(channel_line & (uint64_t)(filter_sets - 1));
}

static void set_free(filter_t *filter, coherent_line_t *line)
{
  int set = set_of(line->pool);
  for (int w = 0; w < filter->ways; w++)
    if (filter->way[set][w] == line) filter->way[set][w] = NULL;
  line->in_set = 0;
}

/* the lowest free way, else the pointer's way, whose line moves to the victim buffer */
static void set_insert(filter_t *filter, coherent_line_t *line, int64_t cycle)
{
  int set = set_of(line->pool);
  int way = -1;
  for (int w = 0; w < filter->ways && way < 0; w++)
    if (!filter->way[set][w]) way = w;
  if (way < 0) {
    way = filter->pointer[set];
    coherent_line_t *victim = filter->way[set][way];
    victim->in_set = 0;

    /* a victim without holders is evicted unseen, so the model takes it out at once */
    victim->in_buffer = victim->holders != 0;
    victim->evict_holders = victim->holders;
    filter->victims_made++;
    if (filter->victim_count == VICTIMS_MAX) model_fail(cycle, "coherent model: victim list full");
    else filter->victims[filter->victim_count++] = victim;
  }
  if (way == filter->pointer[set]) filter->pointer[set] = (filter->pointer[set] + 1) % filter->ways;
  filter->way[set][way] = line;
  line->in_set = 1;
}

/* one row of the outcome table: the line's state after a commit of host by op, and the snoop to each host */
static int outcome(int *holders, int *owner, int host, int op, int snoops[EDG_MAX_HOSTS])
{
  int others = *holders & ~(1 << host);
  int owned_by_other = *owner >= 0 && *owner != host;
  int must_write = 0;
  for (int h = 0; h < (int)EDG_MAX_HOSTS; h++) snoops[h] = 0;
  switch (op) {
  case EDG_OP_RD:
    if (owned_by_other) {
      snoops[*owner] = EDG_RSP_SNP_DATA;
      *owner = -1;
    }
    break;
  case EDG_OP_WR:
  case EDG_OP_WRM:
    for (int h = 0; h < (int)EDG_MAX_HOSTS; h++)
      if (others >> h & 1) snoops[h] = EDG_RSP_SNP_INV;
    *holders = 0;
    *owner = -1;
    break;
  case EDG_OP_RDS:
    if (*owner == host) break;
    if (owned_by_other) snoops[*owner] = EDG_RSP_SNP_DATA;
    *owner = -1;
    *holders |= 1 << host;
    break;
  case EDG_OP_RDO:
    if (*owner == host) break;
    for (int h = 0; h < (int)EDG_MAX_HOSTS; h++)
      if (others >> h & 1) snoops[h] = EDG_RSP_SNP_INV;
    *holders = 1 << host;
    *owner = host;
    break;
  case EDG_OP_WB:
    if (*owner == host) {
      must_write = 1;
      *owner = -1;
    }
    *holders &= ~(1 << host);
    break;
  case EDG_OP_EVC:
    if (*owner == host) *owner = -1;
    *holders &= ~(1 << host);
    break;
  default:
    break;
  }
  return must_write;
}

/* one commit applied in commit order, with its snoops expected and its insert or free */
static int apply_commit(int host, int op, uint64_t pool, int channel, int64_t cycle)
{
  filter_t *filter = &filters[channel];
  coherent_line_t *line = line_find(pool, 1);
  int snoops[EDG_MAX_HOSTS];
  filter->lookups++;
  if (line->holders || line->in_buffer) filter->hits++;
  int must_write = outcome(&line->holders, &line->owner, host, op, snoops);
  for (int h = 0; h < model_hosts(); h++)
    if (snoops[h]) expect_snoop(h, pool, snoops[h]);
  if (line->in_buffer) line->evict_holders = line->holders;
  else if (line->in_set && !line->holders) set_free(filter, line);
  else if (!line->in_set && line->holders) set_insert(filter, line, cycle);
  return must_write;
}

/* commit order derived from the ports */

void edg_model_coherent_derive(int on)
{
  deriving = on;
  derive_checked = 0;
}

static derive_line_t *derive_line(uint64_t pool)
{
  uint32_t bucket = (uint32_t)((pool * 0x9E3779B97F4A7C15ull) >> 54) & (DERIVE_LINES - 1);
  for (derive_line_t *line = derive_lines[bucket]; line; line = line->next)
    if (line->pool == pool) return line;
  derive_line_t *line = (derive_line_t *)calloc(1, sizeof(derive_line_t));
  if (!line) {
    fprintf(stderr, "edg_coherent_model: out of memory\n");
    exit(1);
  }
  line->pool = pool;
  line->next = derive_lines[bucket];
  derive_lines[bucket] = line;
  return line;
}

static void *derive_grow(void *items, int *size, size_t item)
{
  *size = *size ? 2 * *size : 64;
  void *grown = realloc(items, (size_t)*size * item);
  if (!grown) {
    fprintf(stderr, "edg_coherent_model: out of memory\n");
    exit(1);
  }
  return grown;
}

static void derive_event(derive_line_t *line, int host, int opcode, int commit, int snoop_id, int64_t cycle)
{
  if (line->event_count[host] == line->event_size[host])
    line->events[host] =
        (derive_event_t *)derive_grow(line->events[host], &line->event_size[host], sizeof(derive_event_t));
  derive_event_t *event = &line->events[host][line->event_count[host]++];
  event->opcode = opcode;
  event->commit = commit;
  event->snoop_id = snoop_id;
  event->cycle = cycle;
}

static void derive_request(int host, int tag, int op, uint64_t pool, int64_t cycle)
{
  derive_line_t *line = derive_line(pool);
  if (line->commit_count == line->commit_size)
    line->commits = (derive_commit_t *)derive_grow(line->commits, &line->commit_size, sizeof(derive_commit_t));
  derive_commit_t *commit = &line->commits[line->commit_count];
  commit->host = host;
  commit->op = op;
  commit->tag = tag;
  commit->sent = cycle;
  commit->answered = -1;
  derive_tag_line[host][tag & 0xFF] = line;
  derive_tag_commit[host][tag & 0xFF] = line->commit_count++;
}

static void derive_response(int host, int tag, int64_t cycle)
{
  derive_line_t *line = derive_tag_line[host][tag & 0xFF];
  if (!line) return;
  int index = derive_tag_commit[host][tag & 0xFF];
  derive_tag_line[host][tag & 0xFF] = NULL;
  line->commits[index].answered = cycle;
  derive_event(line, host, -1, index, 0, cycle);
}

/* one search state: the next commit of each host, the next event seen by each host, the line and the commit cycle */
typedef struct {
  int next_commit[EDG_MAX_HOSTS];
  int next_event[EDG_MAX_HOSTS];
  int holders;
  int owner;
  int64_t last;
  int tried;
  int order[EDG_MAX_HOSTS];
} derive_state_t;

/* a key of 0 marks a free slot */
typedef struct {
  uint64_t key;
  int64_t last;
} derive_seen_t;

static uint64_t derive_key(const derive_state_t *state, int hosts)
{
  uint64_t key = 0xCBF29CE484222325ull;
  for (int h = 0; h < hosts; h++) {
    key = (key ^ (uint64_t)state->next_commit[h]) * 0x100000001B3ull;
    key = (key ^ (uint64_t)state->next_event[h]) * 0x100000001B3ull;
  }
  key = (key ^ (uint64_t)state->holders) * 0x100000001B3ull;
  key = (key ^ (uint64_t)(state->owner + 1)) * 0x100000001B3ull;
  return key ? key : 1;
}

/* a state seen before with an earlier or equal commit cycle can lead nowhere new */
static int derive_visit(derive_seen_t *seen, const derive_state_t *state, int hosts, int *used)
{
  uint64_t key = derive_key(state, hosts);
  uint32_t at = (uint32_t)(key >> 40) & (DERIVE_SLOTS - 1);
  for (;;) {
    if (!seen[at].key) {
      if (*used >= DERIVE_STATES_MOST) return -1;
      seen[at].key = key;
      seen[at].last = state->last;
      (*used)++;
      return 1;
    }
    if (seen[at].key == key) {
      if (seen[at].last <= state->last) return 0;
      seen[at].last = state->last;
      return 1;
    }
    at = (at + 1) & (DERIVE_SLOTS - 1);
  }
}

/* hosts whose next commit arrived first are tried first */
static void derive_order(const derive_line_t *line, int **commits_of, const int *counts, derive_state_t *state,
                         int hosts)
{
  for (int h = 0; h < hosts; h++) state->order[h] = h;
  for (int i = 1; i < hosts; i++)
    for (int j = i; j > 0; j--) {
      int a = state->order[j - 1], b = state->order[j];
      int64_t sent_a = state->next_commit[a] < counts[a] ? line->commits[commits_of[a][state->next_commit[a]]].sent
                                                          : INT64_MAX;
      int64_t sent_b = state->next_commit[b] < counts[b] ? line->commits[commits_of[b][state->next_commit[b]]].sent
                                                          : INT64_MAX;
      if (sent_b >= sent_a) break;
      state->order[j - 1] = b;
      state->order[j] = a;
    }
  state->tried = 0;
}

/* the commit of a host placed next, if the ports allow it; the next state is written */
static int derive_step(const derive_line_t *line, int **commits_of, const int *counts, const derive_state_t *state,
                       int host, int hosts, derive_state_t *next)
{
  if (state->next_commit[host] >= counts[host]) return 0;
  int index = commits_of[host][state->next_commit[host]];
  const derive_commit_t *commit = &line->commits[index];
  if (state->next_event[host] >= line->event_count[host]) return 0;
  const derive_event_t *own = &line->events[host][state->next_event[host]];
  if (own->opcode != -1 || own->commit != index) return 0;
  int64_t cycle = commit->sent + DERIVE_PORT_TO_COMMIT;
  if (cycle <= state->last) cycle = state->last + 1;
  if (cycle >= commit->answered) return 0;
  *next = *state;
  int snoops[EDG_MAX_HOSTS];
  outcome(&next->holders, &next->owner, host, commit->op, snoops);
  int snoop_id = -1;
  for (int h = 0; h < hosts; h++) {
    if (!snoops[h]) continue;
    if (next->next_event[h] >= line->event_count[h]) return 0;
    const derive_event_t *event = &line->events[h][next->next_event[h]];
    if (event->opcode != snoops[h] || event->cycle <= cycle) return 0;

    /* every snoop of one commit carries its tracker entry */
    if (snoop_id >= 0 && event->snoop_id != snoop_id) return 0;
    snoop_id = event->snoop_id;
    next->next_event[h]++;
  }
  next->next_event[host]++;
  next->next_commit[host]++;
  next->last = cycle;
  return 1;
}

static void derive_event_text(const derive_line_t *line, int host, int at, char *text, size_t size)
{
  if (at >= line->event_count[host]) {
    snprintf(text, size, "nothing");
    return;
  }
  const derive_event_t *event = &line->events[host][at];
  if (event->opcode < 0)
    snprintf(text, size, "the response to opcode %d tag %d sent in cycle %lld, in cycle %lld",
             line->commits[event->commit].op, line->commits[event->commit].tag,
             (long long)line->commits[event->commit].sent, (long long)event->cycle);
  else
    snprintf(text, size, "snoop opcode %d ID 0x%03x in cycle %lld", event->opcode, event->snoop_id,
             (long long)event->cycle);
}

/* a depth-first search over the orders that the ports allow, until one explains every event */
static derive_result_t derive_line_check(derive_line_t *line, derive_seen_t *seen, int64_t cycle,
                                         int *holders_out, int *owner_out)
{
  int hosts = model_hosts();
  int counts[EDG_MAX_HOSTS] = {0};
  int *commits_of[EDG_MAX_HOSTS];
  int events_total = 0;
  for (int h = 0; h < hosts; h++) {
    commits_of[h] = (int *)calloc((size_t)line->commit_count + 1, sizeof(int));
    if (!commits_of[h]) exit(1);
    events_total += line->event_count[h];
  }
  for (int i = 0; i < line->commit_count; i++) {
    derive_commit_t *commit = &line->commits[i];
    commits_of[commit->host][counts[commit->host]++] = i;
    if (commit->answered < 0)
      model_fail(cycle, "pool line 0x%llx: host %d opcode %d tag %d of cycle %lld was never answered, so its "
                 "commit cannot be placed", (unsigned long long)line->pool, commit->host, commit->op, commit->tag,
                 (long long)commit->sent);
  }
  derive_state_t *stack = (derive_state_t *)calloc((size_t)line->commit_count + 1, sizeof(derive_state_t));
  if (!stack) exit(1);
  memset(seen, 0, sizeof(derive_seen_t) * DERIVE_SLOTS);
  int used = 0;
  int depth = 0;
  int deepest = 0;
  derive_state_t deepest_state;
  int found = 0;
  int overflow = 0;
  stack[0].owner = -1;
  stack[0].last = INT64_MIN / 2;
  derive_order(line, commits_of, counts, &stack[0], hosts);
  deepest_state = stack[0];
  while (depth >= 0 && !found && !overflow) {
    derive_state_t *state = &stack[depth];
    if (depth == line->commit_count) {
      int all = 1;
      for (int h = 0; h < hosts; h++)
        if (state->next_event[h] != line->event_count[h]) all = 0;
      if (all) {
        found = 1;
        break;
      }
      depth--;
      continue;
    }
    if (state->tried >= hosts) {
      depth--;
      continue;
    }
    int host = state->order[state->tried++];
    derive_state_t *next = &stack[depth + 1];
    if (!derive_step(line, commits_of, counts, state, host, hosts, next)) continue;
    int visit = derive_visit(seen, next, hosts, &used);
    if (visit < 0) overflow = 1;
    if (visit <= 0) continue;
    depth++;
    derive_order(line, commits_of, counts, next, hosts);
    if (depth > deepest) {
      deepest = depth;
      deepest_state = *next;
    }
  }
  if (found) {
    *holders_out = stack[line->commit_count].holders;
    *owner_out = stack[line->commit_count].owner;
  } else if (overflow)
    model_fail(cycle, "pool line 0x%llx: the commit order search gave up after %d states, so the snoops of its %d "
               "commits are not judged", (unsigned long long)line->pool, used, line->commit_count);
  else {
    model_fail(cycle, "pool line 0x%llx: no commit order of its %d commits explains the %d responses and snoops at the "
               "ports; at most %d commits can be placed, with holders 0x%02x and owner %d after them",
               (unsigned long long)line->pool, line->commit_count, events_total, deepest, deepest_state.holders,
               deepest_state.owner);
    for (int h = 0; h < hosts; h++) {
      char seen_text[160];
      char commit_text[96];
      derive_event_text(line, h, deepest_state.next_event[h], seen_text, sizeof(seen_text));
      if (deepest_state.next_commit[h] < counts[h]) {
        derive_commit_t *commit = &line->commits[commits_of[h][deepest_state.next_commit[h]]];
        snprintf(commit_text, sizeof(commit_text), "opcode %d tag %d sent in cycle %lld", commit->op, commit->tag,
                 (long long)commit->sent);
      } else
        snprintf(commit_text, sizeof(commit_text), "none");
      if (line->event_count[h] || counts[h])
        printf("  host %d: next commit %s, next at its port %s\n", h, commit_text, seen_text);
    }
  }
  if (used > derive_states) derive_states = used;
  for (int h = 0; h < hosts; h++) free(commits_of[h]);
  free(stack);
  return found ? DERIVE_FOUND : overflow ? DERIVE_GAVE_UP : DERIVE_NONE;
}

/*
 * Every line's commits against the ports, once every host is idle. The state that the order found leaves is
 * written into the model's filter for the comparison with the host caches. Returns the lines checked, or minus the
 * lines that no order explains. Lines whose search ran out of states are neither, and are counted in gave_up.
 */
int edg_model_coherent_derive_check(int64_t cycle, int *gave_up)
{
  derive_seen_t *seen = (derive_seen_t *)malloc(sizeof(derive_seen_t) * DERIVE_SLOTS);
  if (!seen) {
    fprintf(stderr, "edg_coherent_model: out of memory\n");
    exit(1);
  }
  int checked = 0, failed = 0;
  *gave_up = 0;
  derive_checked = 1;
  derive_states = 0;
  for (uint32_t b = 0; b < DERIVE_LINES; b++)
    for (derive_line_t *line = derive_lines[b]; line; line = line->next) {
      int holders = 0, owner = -1;
      checked++;
      derive_result_t result = derive_line_check(line, seen, cycle, &holders, &owner);
      if (result == DERIVE_GAVE_UP) (*gave_up)++;
      if (result == DERIVE_NONE) failed++;
      if (result != DERIVE_FOUND) continue;
      coherent_line_t *state = line_find(line->pool, 1);
      state->holders = holders;
      state->owner = owner;
    }
  free(seen);
  return failed ? -failed : checked;
}

/* the most states that the search of one line took, for the test's report */
int edg_model_coherent_derive_states(void) { return derive_states; }

/* the longest list of one line, for the test's report */
int edg_model_coherent_derive_most(void)
{
  int most = 0;
  for (uint32_t b = 0; b < DERIVE_LINES; b++)
    for (derive_line_t *line = derive_lines[b]; line; line = line->next)
      if (line->commit_count > most) most = line->commit_count;
  return most;
}

static void derive_reset(void)
{
  for (uint32_t b = 0; b < DERIVE_LINES; b++) {
    derive_line_t *line = derive_lines[b];
    while (line) {
      derive_line_t *next = line->next;
      free(line->commits);
      for (int h = 0; h < (int)EDG_MAX_HOSTS; h++) free(line->events[h]);
      free(line);
      line = next;
    }
    derive_lines[b] = NULL;
  }
  memset(derive_tag_line, 0, sizeof(derive_tag_line));
  derive_checked = 0;
  derive_states = 0;
}

/*
 * The memory commands of one logged commit on a coherent line, from the line's state before it, which it
 * updates: a write-back of the owner's line first, then the commit's own access. An eviction record leaves the
 * line absent, and its write-back of an owned victim is a poison write when the kind is 1.
 */
void coherent_log_commands(int *holders, int *owner, int host, int op, int *write_back, int *own_access)
{
  int snoops[EDG_MAX_HOSTS];
  int owned_by_other = *owner >= 0 && *owner != host;
  if (op == (int)EDG_RECORD_OP_EVICT) {
    *write_back = *owner >= 0;
    *own_access = 0;
    *holders = 0;
    *owner = -1;
    return;
  }
  *write_back = owned_by_other && op != (int)EDG_OP_WR && op != (int)EDG_OP_WB && op != (int)EDG_OP_EVC;
  int must_write = outcome(holders, owner, host, op, snoops);
  *own_access = op == (int)EDG_OP_WB ? must_write : op != (int)EDG_OP_EVC;
}

/*
 * The commits of hosts a and b to one line, a first or b first, from a state of the line: the holders and owner left,
 * and the snoops each of the two hosts gets, host a in bits [7:0] and host b in [15:8], the first snoop of a host in
 * the low four bits of its byte
 */
int edg_model_coherent_pair(int holders, int owner, int host_a, int op_a, int host_b, int op_b, int a_first,
                            int *snoops_out, int *owner_out)
{
  int snoops[EDG_MAX_HOSTS];
  int seen[2] = {0, 0};
  int hosts[2] = {a_first ? host_a : host_b, a_first ? host_b : host_a};
  int ops[2] = {a_first ? op_a : op_b, a_first ? op_b : op_a};
  *snoops_out = 0;
  for (int step = 0; step < 2; step++) {
    outcome(&holders, &owner, hosts[step], ops[step], snoops);
    for (int which = 0; which < 2; which++) {
      int host = which == 0 ? host_a : host_b;
      if (snoops[host] && seen[which] < 2) *snoops_out |= snoops[host] << (8 * which + 4 * seen[which]++);
    }
  }
  *owner_out = owner;
  return holders;
}

int coherent_request(int host, int tag, int op, uint64_t pool, int channel, int passes, int coherent, int64_t cycle)
{
  if (deriving && passes && coherent) derive_request(host, tag, op, pool, cycle);
  if (!passes || !coherent || !ordered) return 0;
  if (holding) {
    if (held_commit_count == HELD_MAX) {
      model_fail(cycle, "coherent model: too many commits held for one race");
      return 0;
    }
    held_commits[held_commit_count].host = host;
    held_commits[held_commit_count].op = op;
    held_commits[held_commit_count].pool = pool;
    held_commits[held_commit_count].channel = channel;
    held_commits[held_commit_count].cycle = cycle;
    held_commit_count++;
    return 0;
  }
  return apply_commit(host, op, pool, channel, cycle);
}

/* hits of the held commits in a given order, from the line's state before them */
static int held_hits(int first_host)
{
  int hits = 0;
  int snoops[EDG_MAX_HOSTS];
  for (int pass = 0; pass < 2; pass++)
    for (int i = 0; i < held_commit_count; i++) {
      held_commit_t *commit = &held_commits[i];
      if ((commit->host == first_host) != (pass == 0)) continue;
      coherent_line_t *line = line_find(commit->pool, 0);
      int holders = line ? line->holders : 0;
      int owner = line ? line->owner : -1;
      int in_buffer = line ? line->in_buffer : 0;

      /* the earlier held commits of this order change the line first */
      for (int pass_before = 0; pass_before <= pass; pass_before++)
        for (int j = 0; j < held_commit_count; j++) {
          held_commit_t *before = &held_commits[j];
          if (before->pool != commit->pool || (before->host == first_host) != (pass_before == 0)) continue;
          if (pass_before == pass && j >= i) continue;
          outcome(&holders, &owner, before->host, before->op, snoops);
        }
      if (holders || in_buffer) hits++;
    }
  return hits;
}

static int check_snoop(int host, int opcode, uint64_t pool, int64_t cycle);

void edg_model_coherent_hold(int on)
{
  holding = on;
}

/*
 * Applies the held commits with the given host's first, as the test read the order from the ports, and then
 * checks the snoops that arrived meanwhile. When the ports allow either order, the hit count of the other order
 * is kept as a margin on FILTER_HITS.
 */
int edg_model_coherent_release(int first_host, int either_order)
{
  int count = held_commit_count;
  if (either_order && count > 0) {
    int other_host = -1;
    for (int i = 0; i < count; i++)
      if (held_commits[i].host != first_host) other_host = held_commits[i].host;
    if (other_host >= 0) {
      int applied = held_hits(first_host);
      int other = held_hits(other_host);
      int channel = held_commits[0].channel;
      if (other < applied) hits_below[channel] += (uint64_t)(applied - other);
      else hits_above[channel] += (uint64_t)(other - applied);
    }
  }
  holding = 0;
  held_commit_count = 0;
  for (int pass = 0; pass < 2; pass++)
    for (int i = 0; i < count; i++) {
      held_commit_t *commit = &held_commits[i];
      if ((commit->host == first_host) != (pass == 0)) continue;
      apply_commit(commit->host, commit->op, commit->pool, commit->channel, commit->cycle);
    }
  int snoops = held_snoop_count;
  held_snoop_count = 0;
  for (int i = 0; i < snoops; i++)
    check_snoop(held_snoops[i].host, held_snoops[i].opcode, held_snoops[i].pool, held_snoops[i].cycle);
  return count;
}

/* every request on a coherent extent that passed decode committed and looked the filter up once */
void coherent_response(int host, int tag, int channel, int coherent, int passed, int64_t cycle)
{
  if (!passed || channel < 0 || channel >= (int)EDG_MAX_CHANNELS) return;
  if (deriving && coherent) derive_response(host, tag, cycle);
  filters[channel].answered++;
  if (coherent) filters[channel].commits++;
}

/* snoops outstanding to a host that went inactive count as answered */
void coherent_host_down(int host)
{
  for (int id = 0; id < (1 << EDG_SNOOP_ID_BITS); id++) snoop_out[host][id] = 0;
  for (int i = 0; i < expected_count;)
    if (expected[i].host == host) expected_remove(i);
    else i++;
}

/* a snoop at a host port */
void edg_model_snoop(int host, int opcode, int64_t host_line, int snoop_id, int64_t cycle)
{
  int channel = snoop_id >> 8;
  int entry = snoop_id & 0xFF;
  int64_t pool = edg_model_pool_line(host, host_line);
  if (opcode != (int)EDG_RSP_SNP_INV && opcode != (int)EDG_RSP_SNP_DATA) {
    model_fail(cycle, "host %d: snoop opcode %d", host, opcode);
    return;
  }
  if (pool < 0) {
    model_fail(cycle, "host %d: snoop of host line 0x%llx, which the host has not mapped", host,
               (unsigned long long)host_line);
    return;
  }
  if (channel >= model_channels() || edg_channel_of(pool) != channel)
    model_fail(cycle, "host %d: snoop ID 0x%03x names channel %d, the line 0x%llx is on channel %d", host, snoop_id,
               channel, (unsigned long long)pool, edg_channel_of(pool));
  if (!coherent_pool_is_coherent((uint64_t)pool))
    model_fail(cycle, "host %d: snoop of pool line 0x%llx, which is not on a coherent extent", host,
               (unsigned long long)pool);
  if (snoop_out[host][snoop_id])
    model_fail(cycle, "host %d: snoop ID 0x%03x sent again before its answer", host, snoop_id);
  for (int id = 0; id < (1 << EDG_SNOOP_ID_BITS); id++)
    if (snoop_out[host][id] && snoop_pool[host][id] == (uint64_t)pool)
      model_fail(cycle, "host %d: second snoop of pool line 0x%llx while ID 0x%03x is outstanding", host,
                 (unsigned long long)pool, id);
  snoop_out[host][snoop_id] = opcode;
  snoop_pool[host][snoop_id] = (uint64_t)pool;
  snoop_eviction[host][snoop_id] = 0;
  if (channel < model_channels()) filters[channel].snoops++;
  (void)entry;
  if (deriving) derive_event(derive_line((uint64_t)pool), host, opcode, -1, snoop_id, cycle);
  if (!ordered) return;
  if (holding) {
    if (held_snoop_count == HELD_MAX) model_fail(cycle, "coherent model: too many snoops held for one race");
    else {
      held_snoops[held_snoop_count].host = host;
      held_snoops[held_snoop_count].opcode = opcode;
      held_snoops[held_snoop_count].pool = (uint64_t)pool;
      held_snoops[held_snoop_count].cycle = cycle;
      held_snoop_count++;
    }
    return;
  }
  snoop_eviction[host][snoop_id] = check_snoop(host, opcode, (uint64_t)pool, cycle);
}

/* the first expected snoop of the host for the line, else an eviction's, which returns 1 */
static int check_snoop(int host, int opcode, uint64_t pool, int64_t cycle)
{
  for (int i = 0; i < expected_count; i++) {
    if (expected[i].host != host || expected[i].pool != (uint64_t)pool) continue;
    if (expected[i].kind != opcode)
      model_fail(cycle, "host %d: snoop opcode %d for pool line 0x%llx, the commit order gives opcode %d", host, opcode,
                 (unsigned long long)pool, expected[i].kind);
    expected_remove(i);
    return 0;
  }
  coherent_line_t *line = line_find((uint64_t)pool, 0);
  if (line && line->in_buffer && (line->evict_holders >> host & 1) && opcode == (int)EDG_RSP_SNP_INV) {
    line->evict_holders &= ~(1 << host);
    if (!line->evict_holders) {
      line->in_buffer = 0;
      line->holders = 0;
      line->owner = -1;
    }
    return 1;
  }
  model_fail(cycle, "host %d: snoop opcode %d for pool line 0x%llx, which no commit in the model's order makes", host,
             opcode, (unsigned long long)pool);
  return 0;
}

/* an answer at a host port; the data of an owner's answer waits for its write-back */
void edg_model_answer(int host, int opcode, int snoop_id, const svBitVecVal *data, int poison, int64_t cycle)
{
  int channel = snoop_id >> 8;
  int entry = snoop_id & 0xFF;
  if (snoop_id < 0 || snoop_id >= (1 << EDG_SNOOP_ID_BITS) || !snoop_out[host][snoop_id]) {
    model_fail(cycle, "host %d answered snoop ID 0x%03x, which is not outstanding", host, snoop_id);
    return;
  }
  snoop_out[host][snoop_id] = 0;
  if (opcode != (int)EDG_OP_SNP_DATA_ACK) return;
  owner_data_t *slot = &owner_data[channel][entry];
  if (slot->valid && !slot->written)
    model_fail(cycle, "channel %d entry %d: a second owner's answer before the first was written back", channel, entry);
  slot->valid = 1;
  slot->written = 0;
  slot->failed = 0;
  slot->failed_resp = 0;
  slot->poisoned = 0;
  slot->eviction = snoop_eviction[host][snoop_id];
  slot->pool = snoop_pool[host][snoop_id];
  slot->poison = poison;
  slot->cycle = cycle;
  for (int i = 0; i < LINE_WORDS; i++) slot->data[i] = data[i];
}

/* an AW with no host write behind it must be an owner's write-back or a poison write */
int coherent_expects_write(int channel, int id, uint64_t pool)
{
  owner_data_t *slot = &owner_data[channel][id & 0xFF];
  if (slot->valid && slot->pool == pool && (!slot->written || (slot->failed && !slot->poisoned))) return 1;
  return lost_find(pool) >= 0;
}

static int is_poison_write(const uint32_t *data, uint64_t strobe, int user)
{
  if (strobe != ~0ull || !user) return 0;
  for (int i = 0; i < LINE_WORDS; i++)
    if (data[i]) return 0;
  return 1;
}

/* a W beat that is the write-back of an owner's answer, or the poison write after a failed one */
int coherent_take_write(int channel, int id, uint64_t pool, const uint32_t *data, uint64_t strobe, int user,
                        int64_t cycle)
{
  owner_data_t *slot = &owner_data[channel][id & 0xFF];
  int lost = lost_find(pool);
  if (lost >= 0 && is_poison_write(data, strobe, user) && !(slot->valid && slot->pool == pool)) {
    lost_used[lost] = 1;
    poison_writes[channel]++;
    return 1;
  }
  if (!slot->valid || slot->pool != pool) return 0;
  if (!slot->written) {
    if (strobe != ~0ull || user != slot->poison || memcmp(data, slot->data, sizeof(slot->data)) != 0) return 0;
    slot->written = 1;
    filters[channel].data_answers++;
    return 1;
  }
  if (slot->failed && !slot->poisoned && is_poison_write(data, strobe, user)) {
    /* only the ordered model tells an eviction's answer from a commit's */
    if (ordered && !slot->eviction) slot->poisoned = 1;
    else slot->valid = 0;
    return 1;
  }
  (void)cycle;
  return 0;
}

/* the commit's own access follows its write-back; a WR discards the owner's line. The code of a
   failed write-back is returned, because the commit's response carries it */
int coherent_own_access(int channel, int id, uint64_t pool, int op, int64_t cycle)
{
  owner_data_t *slot = &owner_data[channel][id & 0xFF];
  int resp = 0;
  if (!slot->valid || slot->pool != pool) return 0;
  if (!slot->written && op == (int)EDG_OP_WR) {
    slot->valid = 0;
    return 0;
  }
  if (!slot->written)
    model_fail(cycle, "channel %d id %d: access to pool line 0x%llx before the owner's answer of cycle %lld was written "
               "back", channel, id, (unsigned long long)pool, (long long)slot->cycle);
  else if (slot->failed && !slot->poisoned)
    model_fail(cycle, "channel %d id %d: access to pool line 0x%llx before the poison write that follows a failed "
               "write-back", channel, id, (unsigned long long)pool);
  else if (slot->poisoned)
    resp = slot->failed_resp;
  slot->valid = 0;
  return resp;
}

void coherent_note_b(int channel, int id, int resp, int64_t cycle)
{
  owner_data_t *slot = &owner_data[channel][id & 0xFF];
  (void)cycle;
  if (!slot->valid || !slot->written || slot->failed) return;
  if (resp == (int)EDG_AXI_RESP_SLVERR || resp == (int)EDG_AXI_RESP_DECERR) {
    slot->failed = 1;
    slot->failed_resp = resp;
  } else
    slot->valid = 0;
}

/* filter counters the model predicts, for the register checks of a test */
int64_t edg_model_filter_count(int channel, int which)
{
  filter_t *filter = &filters[channel];
  switch (which) {
  case 0: return (int64_t)(filter->lookups + filter->victims_made);
  case 6: return (int64_t)filter->commits;
  case 7: return (int64_t)filter->answered;
  case 1: return (int64_t)filter->hits;
  case 2: return (int64_t)filter->victims_made;
  case 4: return (int64_t)filter->snoops;
  case 5: return (int64_t)filter->data_answers;
  case 8: return (int64_t)hits_below[channel];
  case 9: return (int64_t)hits_above[channel];
  default: return 0;
  }
}

/* every holder that the model's filter lists, for the end-of-test comparison with the host caches */
int edg_model_filter_holders(int64_t pool)
{
  coherent_line_t *line = line_find((uint64_t)pool, 0);
  if (!line) return 0;
  return line->in_buffer ? line->evict_holders : line->holders;
}

int edg_model_filter_owner(int64_t pool)
{
  coherent_line_t *line = line_find((uint64_t)pool, 0);
  return line && !line->in_buffer ? line->owner : -1;
}

int edg_model_expected_snoops(void) { return expected_count; }

void coherent_reset(void)
{
  for (uint32_t b = 0; b < COHERENT_LINES; b++) {
    coherent_line_t *line = lines[b];
    while (line) {
      coherent_line_t *next = line->next;
      free(line);
      line = next;
    }
    lines[b] = NULL;
  }
  for (int c = 0; c < (int)EDG_MAX_CHANNELS; c++) {
    memset(&filters[c], 0, sizeof(filter_t));
    filters[c].sets = filter_sets;
    filters[c].ways = filter_ways;
  }
  memset(owner_data, 0, sizeof(owner_data));
  memset(snoop_out, 0, sizeof(snoop_out));
  memset(snoop_eviction, 0, sizeof(snoop_eviction));
  memset(poison_writes, 0, sizeof(poison_writes));
  memset(hits_below, 0, sizeof(hits_below));
  memset(hits_above, 0, sizeof(hits_above));
  derive_reset();
  lost_count = 0;
  expected_count = 0;
  holding = 0;
  held_commit_count = 0;
  held_snoop_count = 0;
}

/* every owner's answer was written back or discarded, and every snoop the order needs was seen */
void coherent_final(int64_t cycle)
{
  if (deriving && !derive_checked) model_fail(cycle, "coherent model: the commit order was recorded but never checked");
  for (int c = 0; c < model_channels(); c++)
    for (int e = 0; e < ENTRIES; e++) {
      owner_data_t *slot = &owner_data[c][e];
      if (slot->valid && !slot->written)
        model_fail(cycle, "channel %d entry %d: the owner's answer of cycle %lld for pool line 0x%llx was never written "
                   "back", c, e, (long long)slot->cycle, (unsigned long long)slot->pool);
      else if (slot->valid && slot->failed && !slot->poisoned)
        model_fail(cycle, "channel %d entry %d: no poison write followed the failed write-back of pool line 0x%llx", c, e,
                   (unsigned long long)slot->pool);
    }
  for (int i = 0; i < expected_count && i < 8; i++)
    model_fail(cycle, "host %d never got the snoop opcode %d for pool line 0x%llx that the commit order needs",
               expected[i].host, expected[i].kind, (unsigned long long)expected[i].pool);
  for (int h = 0; h < model_hosts(); h++)
    for (int id = 0; id < (1 << EDG_SNOOP_ID_BITS); id++)
      if (snoop_out[h][id]) model_fail(cycle, "host %d never answered snoop ID 0x%03x", h, id);
}

#ifdef __cplusplus
}
#endif

