#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define MAX_HOSTS 8
#define SLOTS 2
#define MAX_WALKS 16

enum opcode { OP_RD, OP_WR, OP_WRM, OP_RDS, OP_RDO, OP_WB, OP_EVC };
enum walk_reason { WALK_NONE, WALK_RELEASE, WALK_FATAL, WALK_CAPTURE, WALK_REPLAY };
enum slot_state { SLOT_FREE, SLOT_RESERVED, SLOT_VICTIM, SLOT_LEAVING };
enum place { PLACE_NONE, PLACE_SET, PLACE_BUFFER };

struct way {
  int valid;
  uint64_t line;
  unsigned holders;
  int owned;
};

struct victim {
  uint64_t line;
  unsigned holders;
  int owned;
  int poison;
  int host;
  int index;
};

struct walk {
  int reason;
  int host;
  uint64_t extent;
};

// plan of one lookup and the line's state after it
struct plan {
  unsigned snoop_inv;
  unsigned snoop_data;
  int owner_valid;
  int owner;
  int write_back;
  int poison_write;
  int lands;
  int hit;
  int victim;
  uint64_t victim_line;
  unsigned victim_holders;
  int victim_owned;
  int victim_host;
  int victim_index;
  unsigned holders_after;
  int owned_after;
  int place_after;
  int release;
  int walk_done;
  int walks_ended;
  int paused;
};

struct model {
  int sets;
  int ways;
  int hosts;
  int extent_shift;
  struct way *way;
  int *pointer;
  struct victim victim[MAX_HOSTS * SLOTS];
  int victims;
  int slot[MAX_HOSTS][SLOTS];

  // walks, the running one first
  struct walk walk[MAX_WALKS];
  int walks;
  int walk_set;
  int walk_started;
  int walk_host;
  int walk_index;

  // hosts seen fatal by the commits
  unsigned fatal;

  struct plan last;
  int faults;
  unsigned long long lookups;
  unsigned long long victims_made;
};

// step that the rules forbid, counted for the bench
static void fault(struct model *m, const char *text, int a, int b) {
  m->faults++;
  printf("filter model: ");
  printf(text, a, b);
  printf("\n");
}

static struct way *way_at(struct model *m, int set, int w) { return &m->way[set * m->ways + w]; }

static int set_of(const struct model *m, uint64_t line) { return (int)(line & (uint64_t)(m->sets - 1)); }

static int lowest(unsigned mask) {
  for (int x = 0; x < MAX_HOSTS; x++) {
    if (mask & (1u << x)) return x;
  }
  return -1;
}

// slots

static int first_free(const struct model *m, int host) {
  for (int i = 0; i < SLOTS; i++) {
    if (m->slot[host][i] == SLOT_FREE) return i;
  }
  return -1;
}

static int line_count(const struct model *m) {
  int n = m->victims;
  for (int i = 0; i < m->sets * m->ways; i++) n += m->way[i].valid;
  return n;
}

static void push_victim(struct model *m, uint64_t line, unsigned holders, int owned, int host, int index,
                        struct plan *p) {
  struct victim *v;
  if (m->victims == m->hosts * SLOTS) {
    fault(m, "victim buffer overflow with %d victims%.0d", m->victims, 0);
    return;
  }
  v = &m->victim[m->victims++];
  v->line = line;
  v->holders = holders;
  v->owned = owned;
  v->poison = 0;
  v->host = host;
  v->index = index;
  m->slot[host][index] = SLOT_VICTIM;
  m->victims_made++;
  p->victim = 1;
  p->victim_line = line;
  p->victim_holders = holders;
  p->victim_owned = owned;
  p->victim_host = host;
  p->victim_index = index;
}

static int find_victim(const struct model *m, uint64_t line) {
  for (int i = 0; i < m->victims; i++) {
    if (m->victim[i].line == line) return i;
  }
  return -1;
}

static int find_way(struct model *m, uint64_t line) {
  int set = set_of(m, line);
  for (int w = 0; w < m->ways; w++) {
    struct way *e = way_at(m, set, w);
    if (e->valid && e->line == line) return w;
  }
  return -1;
}

// outcome table

// A commit does not snoop a fatal holder, which only leaves the holders, but still names a fatal
// owner, whose answer the tracker counts as a lost line. A line whose fatal owner the fatal walk
// has cleared is marked poisoned until the first commit that reads it makes the poison write or a
// WR writes over it.
static void snoop(struct plan *p, int x, int data, int owner) {
  if (data) {
    p->snoop_data |= 1u << x;
  } else {
    p->snoop_inv |= 1u << x;
  }
  if (owner) {
    p->owner_valid = 1;
    p->owner = x;
  }
}

static void invalidate_others(struct model *m, struct plan *p, unsigned holders, int owned, int a) {
  for (int x = 0; x < m->hosts; x++) {
    if (x != a && (holders & (1u << x)) && (owned || !(m->fatal & (1u << x)))) snoop(p, x, 0, owned);
  }
}

static void outcome(struct model *m, int opcode, int a, unsigned *holders, int *owned, int *poison,
                    struct plan *p) {
  unsigned self = 1u << a;
  int owner = *owned ? lowest(*holders) : -1;
  int other_owner = *owned && owner != a;
  int owner_fatal = other_owner && (m->fatal & (1u << owner));

  // RDS and RDO of a fatal host act as RD, and its EVC changes nothing
  if (m->fatal & self) {
    if (opcode == OP_RDS || opcode == OP_RDO) opcode = OP_RD;
    if (opcode == OP_EVC) opcode = -1;
  }

  switch (opcode) {
    case OP_RD:
      if (other_owner) {
        snoop(p, owner, 1, 1);
        *owned = 0;
        if (owner_fatal) *holders &= ~(1u << owner);
      }
      p->poison_write = *poison;
      *poison = 0;
      break;
    case OP_WR:
    case OP_WRM:
      invalidate_others(m, p, *holders, *owned, a);
      p->poison_write = opcode == OP_WRM && *poison;
      *holders = 0;
      *owned = 0;
      *poison = 0;
      break;
    case OP_RDS:
      if (other_owner) {
        snoop(p, owner, 1, 1);
        *owned = 0;
        if (owner_fatal) *holders &= ~(1u << owner);
      }
      p->poison_write = *poison;
      *poison = 0;
      *holders |= self;
      break;
    case OP_RDO:
      if (!(*owned && owner == a)) {
        invalidate_others(m, p, *holders, *owned, a);
        *holders = self;
        *owned = 1;
      }
      p->poison_write = *poison;
      *poison = 0;
      break;
    case OP_WB:
    case OP_EVC:
      if (*holders & self) {
        p->lands = opcode == OP_WB && *owned;
        *holders &= ~self;
        *owned = 0;
      }
      break;
    default:
      break;
  }
  if (*holders == 0) *owned = 0;
  p->write_back = p->owner_valid && opcode != OP_WR;
}

static void eviction_outcome(struct model *m, struct victim *v, struct plan *p) {
  for (int x = 0; x < m->hosts; x++) {
    if ((v->holders & (1u << x)) && (v->owned || !(m->fatal & (1u << x)))) snoop(p, x, 0, v->owned);
  }
  p->write_back = p->owner_valid;
  p->poison_write = v->poison;
}

// fatal host out of a victim
static void clear_victim(struct victim *v, int host) {
  if (v->holders & (1u << host)) {
    if (v->owned) {
      v->owned = 0;
      v->poison = 1;
    }
    v->holders &= ~(1u << host);
  }
}

// pointer as read, 0 in a set that holds no line
static int pointer_of(struct model *m, int set) {
  for (int w = 0; w < m->ways; w++) {
    if (way_at(m, set, w)->valid) return m->pointer[set];
  }
  return 0;
}

// insert into the lowest free way or the pointer's way
static void insert(struct model *m, uint64_t line, unsigned holders, int owned, int maker, int index,
                   struct plan *p) {
  int set = set_of(m, line);
  int target = -1;
  int pointer = pointer_of(m, set);
  for (int w = 0; w < m->ways && target < 0; w++) {
    if (!way_at(m, set, w)->valid) target = w;
  }
  if (target < 0) {
    struct way *old;
    target = pointer;
    old = way_at(m, set, target);
    if (index < 0 || m->slot[maker][index] != SLOT_RESERVED) {
      fault(m, "victim of host %d made without a reserved slot%.0d", maker, 0);
      index = index < 0 ? 0 : index;
    }
    push_victim(m, old->line, old->holders, old->owned, maker, index, p);
  }
  if (target == pointer) m->pointer[set] = (pointer + 1) % m->ways;
  way_at(m, set, target)->valid = 1;
  way_at(m, set, target)->line = line;
  way_at(m, set, target)->holders = holders;
  way_at(m, set, target)->owned = owned;
}

// model life

void *edg_filter_model_new(int sets, int ways, int hosts, int extent_shift) {
  struct model *m = calloc(1, sizeof *m);
  m->sets = sets;
  m->ways = ways;
  m->hosts = hosts;
  m->extent_shift = extent_shift;
  m->way = calloc((size_t)(sets * ways), sizeof *m->way);
  m->pointer = calloc((size_t)sets, sizeof *m->pointer);
  return m;
}

void edg_filter_model_reset(void *handle) {
  struct model *m = handle;
  memset(m->way, 0, (size_t)(m->sets * m->ways) * sizeof *m->way);
  memset(m->pointer, 0, (size_t)m->sets * sizeof *m->pointer);
  memset(m->victim, 0, sizeof m->victim);
  memset(m->slot, 0, sizeof m->slot);
  memset(&m->last, 0, sizeof m->last);
  m->victims = 0;
  m->walks = 0;
  m->walk_set = 0;
  m->walk_started = 0;
  m->walk_host = -1;
  m->walk_index = -1;
  m->fatal = 0;
}

void edg_filter_model_set_fatal(void *handle, int mask) { ((struct model *)handle)->fatal = (unsigned)mask; }

int edg_filter_model_take_faults(void *handle) {
  struct model *m = handle;
  int n = m->faults;
  m->faults = 0;
  return n;
}

// slots

// reservation by an RDS or RDO grant in F1
int edg_filter_model_reserve(void *handle, int host) {
  struct model *m = handle;
  int i = first_free(m, host);
  if (i >= 0) {
    m->slot[host][i] = SLOT_RESERVED;
  } else {
    fault(m, "grant of host %d with no free slot%.0d", host, 0);
  }
  return i;
}

// release at F3 when no victim was made
void edg_filter_model_release(void *handle, int host, int index) {
  struct model *m = handle;
  if (index < 0 || m->slot[host][index] != SLOT_RESERVED) {
    fault(m, "release of slot %d.%d, which is not reserved", host, index);
    return;
  }
  m->slot[host][index] = SLOT_FREE;
}

void edg_filter_model_complete(void *handle, int host, int index) {
  struct model *m = handle;
  if (m->slot[host][index] != SLOT_LEAVING) {
    fault(m, "completion of slot %d.%d, which holds no eviction", host, index);
  }
  m->slot[host][index] = SLOT_FREE;
}

int edg_filter_model_free_slots(void *handle, int host) {
  struct model *m = handle;
  int n = 0;
  for (int i = 0; i < SLOTS; i++) n += m->slot[host][i] == SLOT_FREE;
  return n;
}

int edg_filter_model_slot_state(void *handle, int host, int index) { return ((struct model *)handle)->slot[host][index]; }

int edg_filter_model_line_count(void *handle) { return line_count(handle); }

int edg_filter_model_victims(void *handle) { return ((struct model *)handle)->victims; }

// oldest victim
int edg_filter_model_head(void *handle, uint64_t *line, int *poison) {
  struct model *m = handle;
  if (m->victims == 0) return 0;
  *line = m->victim[0].line;
  *poison = m->victim[0].poison;
  return 1;
}

// lookups

static void clear_plan(struct plan *p) { memset(p, 0, sizeof *p); }

void edg_filter_model_commit(void *handle, int host, int opcode, uint64_t line, int index) {
  struct model *m = handle;
  struct plan *p = &m->last;
  unsigned holders = 0;
  int owned = 0;
  int poison = 0;
  int w;
  int b;

  clear_plan(p);
  m->lookups++;
  w = find_way(m, line);
  b = w < 0 ? find_victim(m, line) : -1;
  if (w >= 0) {
    struct way *e = way_at(m, set_of(m, line), w);
    p->hit = 1;
    holders = e->holders;
    owned = e->owned;
    outcome(m, opcode, host, &holders, &owned, &poison, p);
    e->holders = holders;
    e->owned = owned;
    e->valid = holders != 0;
    p->place_after = e->valid ? PLACE_SET : PLACE_NONE;
  } else if (b >= 0) {
    struct victim *v = &m->victim[b];
    p->hit = 1;
    holders = v->holders;
    owned = v->owned;
    poison = v->poison;
    outcome(m, opcode, host, &holders, &owned, &poison, p);
    v->holders = holders;
    v->owned = owned;
    v->poison = poison;
    p->place_after = PLACE_BUFFER;
  } else {
    outcome(m, opcode, host, &holders, &owned, &poison, p);
    if (holders != 0) {
      insert(m, line, holders, owned, host, index, p);
      p->place_after = PLACE_SET;
    }
  }
  if (index >= 0 && !p->victim && (opcode == OP_RDS || opcode == OP_RDO)) p->release = 1;
  p->holders_after = holders;
  p->owned_after = owned;
}

// The victim leaves the buffer at the eviction's lookup, while its slot stays taken until the
// eviction completes.
int edg_filter_model_eviction(void *handle, uint64_t *line) {
  struct model *m = handle;
  struct plan *p = &m->last;
  struct victim v;

  clear_plan(p);
  m->lookups++;
  if (m->victims == 0) {
    fault(m, "eviction grant with an empty victim buffer%.0d%.0d", 0, 0);
    return 0;
  }
  v = m->victim[0];
  memmove(&m->victim[0], &m->victim[1], (size_t)(m->victims - 1) * sizeof v);
  m->victims--;
  eviction_outcome(m, &v, p);
  m->slot[v.host][v.index] = SLOT_LEAVING;
  p->victim_line = v.line;
  p->victim_holders = v.holders;
  p->victim_owned = v.owned;
  p->victim_host = v.host;
  p->victim_index = v.index;
  p->place_after = PLACE_NONE;
  *line = v.line;
  return 1;
}

// walks

static int walk_takes(const struct model *m, const struct walk *k, const struct way *e) {
  if (!e->valid) return 0;
  switch (k->reason) {
    case WALK_RELEASE:
      return (e->line >> m->extent_shift) == k->extent;
    case WALK_FATAL:
      return e->owned && (e->holders & (1u << k->host));
    default:
      return 1;
  }
}

// Host whose slot the next step reserves, or -1 with no walk. A fatal walk takes its host's own
// slots, the others the lowest free slot of any host, and host 0 stands for none free.
int edg_filter_model_walk_needs(void *handle) {
  struct model *m = handle;
  if (m->walks == 0 || m->walk_set >= m->sets) return -1;
  if (m->walk[0].reason == WALK_FATAL) return m->walk[0].host;
  for (int x = 0; x < m->hosts; x++) {
    if (first_free(m, x) >= 0) return x;
  }
  return 0;
}

// The step's slot is reserved in the cycle of its request, after that cycle's grant and F3
// release and before its completion. A step without a slot is paused when it enters F1.
int edg_filter_model_walk_reserve(void *handle) {
  struct model *m = handle;
  int host = edg_filter_model_walk_needs(m);
  m->walk_host = -1;
  m->walk_index = -1;
  if (host < 0) {
    fault(m, "walk step requested with no walk%.0d%.0d", 0, 0);
    return -1;
  }
  if (first_free(m, host) < 0) return -1;
  m->walk_host = host;
  m->walk_index = first_free(m, host);
  m->slot[host][m->walk_index] = SLOT_RESERVED;
  return host;
}

int edg_filter_model_walk_reason(void *handle) {
  struct model *m = handle;
  return m->walks ? m->walk[0].reason : WALK_NONE;
}

int edg_filter_model_walk_set(void *handle) { return ((struct model *)handle)->walk_set; }

int edg_filter_model_walks(void *handle) { return ((struct model *)handle)->walks; }

static void finish_walk(struct model *m) {
  memmove(&m->walk[0], &m->walk[1], (size_t)(m->walks - 1) * sizeof m->walk[0]);
  m->walks--;
  m->walk_set = 0;
  m->walk_started = 0;
}

// walks on an empty filter end at once
static int settle_walks(struct model *m) {
  int ended = 0;
  while (m->walks && !m->walk_started && line_count(m) == 0) {
    finish_walk(m);
    ended++;
  }
  return ended;
}

int edg_filter_model_walk_start(void *handle, int reason, int host, uint64_t extent) {
  struct model *m = handle;
  if (m->walks == MAX_WALKS) {
    fault(m, "more than %d walks waiting%.0d", MAX_WALKS, 0);
    return 0;
  }
  m->walk[m->walks].reason = reason;
  m->walk[m->walks].host = host;
  m->walk[m->walks].extent = extent;
  m->walks++;
  return settle_walks(m);
}

// A step changes nothing when its request found no slot left, because the request can meet a
// grant that takes the last one. A set with a further victim is stepped again.
int edg_filter_model_walk_step(void *handle) {
  struct model *m = handle;
  struct plan *p = &m->last;
  struct walk *k;
  int host = m->walk_host;
  int index = m->walk_index;
  int taken = 0;
  int more = 0;

  clear_plan(p);
  m->walk_host = -1;
  m->walk_index = -1;
  if (m->walks == 0) {
    fault(m, "walk step with no walk%.0d%.0d", 0, 0);
    return 0;
  }
  if (host < 0) {
    p->paused = 1;
    return 0;
  }
  if (m->slot[host][index] != SLOT_RESERVED) fault(m, "walk step into slot %d.%d, not reserved", host, index);
  p->victim_host = host;
  p->victim_index = index;
  k = &m->walk[0];
  // every step of a fatal walk takes its host out of the whole buffer
  if (k->reason == WALK_FATAL) {
    for (int i = 0; i < m->victims; i++) clear_victim(&m->victim[i], k->host);
  }
  m->walk_started = 1;

  for (int w = 0; w < m->ways; w++) {
    struct way *e = way_at(m, m->walk_set, w);
    if (!e->valid) continue;
    if (k->reason == WALK_FATAL && !e->owned && (e->holders & (1u << k->host))) {
      e->holders &= ~(1u << k->host);
      if (e->holders == 0) e->valid = 0;
      continue;
    }
    if (!walk_takes(m, k, e)) continue;
    if (taken) {
      more = 1;
      continue;
    }
    push_victim(m, e->line, e->holders, e->owned, host, index, p);
    if (k->reason == WALK_FATAL) clear_victim(&m->victim[m->victims - 1], k->host);
    e->valid = 0;
    e->holders = 0;
    e->owned = 0;
    taken = 1;
  }
  if (!taken) p->release = 1;
  if (!more) m->walk_set++;
  if (m->walk_set >= m->sets) {
    p->walk_done = 1;
    finish_walk(m);
    p->walks_ended = 1 + settle_walks(m);
  }
  return p->walk_done;
}

// plan of the last lookup

void edg_filter_model_plan(void *handle, int *snoop_inv, int *snoop_data, int *owner_valid, int *owner,
                           int *write_back, int *poison_write, int *lands, int *hit) {
  struct plan *p = &((struct model *)handle)->last;
  *snoop_inv = (int)p->snoop_inv;
  *snoop_data = (int)p->snoop_data;
  *owner_valid = p->owner_valid;
  *owner = p->owner;
  *write_back = p->write_back;
  *poison_write = p->poison_write;
  *lands = p->lands;
  *hit = p->hit;
}

void edg_filter_model_plan_victim(void *handle, int *made, uint64_t *line, int *holders, int *owned,
                                  int *host, int *index) {
  struct plan *p = &((struct model *)handle)->last;
  *made = p->victim;
  *line = p->victim_line;
  *holders = (int)p->victim_holders;
  *owned = p->victim_owned;
  *host = p->victim_host;
  *index = p->victim_index;
}

void edg_filter_model_plan_state(void *handle, int *holders, int *owned, int *place, int *release,
                                 int *walks_ended, int *paused) {
  struct plan *p = &((struct model *)handle)->last;
  *paused = p->paused;
  *holders = (int)p->holders_after;
  *owned = p->owned_after;
  *place = p->place_after;
  *release = p->release;
  *walks_ended = p->walks_ended;
}

// line state for the bench's own checks
int edg_filter_model_line_state(void *handle, uint64_t line, int *holders, int *owned, int *poison) {
  struct model *m = handle;
  int w = find_way(m, line);
  int b;
  *poison = 0;
  if (w >= 0) {
    *holders = (int)way_at(m, set_of(m, line), w)->holders;
    *owned = way_at(m, set_of(m, line), w)->owned;
    return PLACE_SET;
  }
  b = find_victim(m, line);
  if (b >= 0) {
    *holders = (int)m->victim[b].holders;
    *owned = m->victim[b].owned;
    *poison = m->victim[b].poison;
    return PLACE_BUFFER;
  }
  *holders = 0;
  *owned = 0;
  return PLACE_NONE;
}

int edg_filter_model_pointer(void *handle, int set) { return pointer_of(handle, set); }

int edg_filter_model_way(void *handle, int set, int w, uint64_t *line, int *holders, int *owned) {
  struct way *e = way_at(handle, set, w);
  *line = e->line;
  *holders = (int)e->holders;
  *owned = e->owned;
  return e->valid;
}
