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
  (void)tag;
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
  (void)host;
  (void)tag;
  (void)cycle;
  if (!passed || channel < 0 || channel >= (int)EDG_MAX_CHANNELS) return;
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
  lost_count = 0;
  expected_count = 0;
  holding = 0;
  held_commit_count = 0;
  held_snoop_count = 0;
}

/* every owner's answer was written back or discarded, and every snoop the order needs was seen */
void coherent_final(int64_t cycle)
{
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

