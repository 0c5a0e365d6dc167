#include <limits.h>
#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
#define WF_DPI extern "C"
#else
#define WF_DPI
#endif

#define LINE_BYTES 64
#define HALF_BYTES 32
#define CORE_IDS 32
#define MAX_OTHERS 8
#define HASH_SIZE 4096
#define MAX_PRINT 40

/* LINES AND VERSIONS */
/* Every value a line has held in coherence order is kept, so that a load can be matched against
   any value the line had between its acceptance and its response. */
typedef struct {
  int64_t cycle;
  uint8_t val[LINE_BYTES];
  int poison;
} version_t;

typedef struct line {
  uint64_t addr;
  struct line *next;
  uint8_t mem[LINE_BYTES];
  int mem_poison;
  version_t *ver;
  int nver;
  int cap;
  uint8_t copy[MAX_OTHERS][LINE_BYTES];
  int copy_valid[MAX_OTHERS];
  int copy_poison[MAX_OTHERS];
  int last_seen;
  int error_ok;
} line_t;

typedef struct {
  int active;
  int store;
  line_t *line;
  int half;
  uint8_t data[HALF_BYTES];
  uint32_t strobe;
  int64_t seq;
  int64_t accept_cycle;
  int lower;
  int upper;
  int committed;
} core_slot_t;

static line_t *table[HASH_SIZE];
static core_slot_t slots[CORE_IDS];
static int64_t next_seq;
static int errors;
static int printed;
static int verbose;
static int all_errors_ok;
static int64_t loads_checked, stores_committed, data_checked, other_stores, early_commits;
static uint64_t rng_state = 1;

static void fail(const char *fmt, ...) __attribute__((format(printf, 1, 2)));

static void fail(const char *fmt, ...) {
  va_list args;
  errors++;
  if (printed++ >= MAX_PRINT) return;
  va_start(args, fmt);
  printf("ERROR ref model: ");
  vprintf(fmt, args);
  printf("\n");
  va_end(args);
  fflush(stdout);
}

static uint64_t mix(uint64_t x) {
  x += 0x9e3779b97f4a7c15ULL;
  x = (x ^ (x >> 30)) * 0xbf58476d1ce4e5b9ULL;
  x = (x ^ (x >> 27)) * 0x94d049bb133111ebULL;
  return x ^ (x >> 31);
}

static uint8_t rand_byte(void) {
  rng_state = mix(rng_state);
  return (uint8_t)(rng_state >> 24);
}

/* LINE TABLE */
static line_t *find_line(uint64_t addr) {
  unsigned h = (unsigned)(mix(addr) % HASH_SIZE);
  line_t *l;
  for (l = table[h]; l; l = l->next)
    if (l->addr == addr) return l;
  l = (line_t *)calloc(1, sizeof(line_t));
  l->addr = addr;
  for (int w = 0; w < LINE_BYTES / 8; w++) {
    uint64_t v = mix(addr * 8 + (uint64_t)w);
    memcpy(&l->mem[w * 8], &v, 8);
  }
  l->cap = 16;
  l->ver = (version_t *)calloc((size_t)l->cap, sizeof(version_t));
  memcpy(l->ver[0].val, l->mem, LINE_BYTES);
  l->nver = 1;
  l->next = table[h];
  table[h] = l;
  return l;
}

static version_t *latest(line_t *l) { return &l->ver[l->nver - 1]; }

static int push_version(line_t *l, int64_t cycle, const uint8_t *val, int poison) {
  if (l->nver == l->cap) {
    l->cap *= 2;
    l->ver = (version_t *)realloc(l->ver, (size_t)l->cap * sizeof(version_t));
  }
  l->ver[l->nver].cycle = cycle;
  memcpy(l->ver[l->nver].val, val, LINE_BYTES);
  l->ver[l->nver].poison = poison;
  return l->nver++;
}

static void apply_store(uint8_t *val, const core_slot_t *s) {
  for (int i = 0; i < HALF_BYTES; i++)
    if (s->strobe >> i & 1) val[s->half * HALF_BYTES + i] = s->data[i];
}

/* Uncommitted stores of the core to a line, oldest first. */
static int pending_stores(line_t *l, int *ids) {
  int n = 0;
  for (int id = 0; id < CORE_IDS; id++)
    if (slots[id].active && slots[id].store && !slots[id].committed && slots[id].line == l)
      ids[n++] = id;
  for (int i = 1; i < n; i++)
    for (int j = i; j > 0 && slots[ids[j]].seq < slots[ids[j - 1]].seq; j--) {
      int t = ids[j];
      ids[j] = ids[j - 1];
      ids[j - 1] = t;
    }
  return n;
}

/* A store joins coherence order: loads accepted after it must see it, loads accepted before it
   must not. */
static void commit_store(int64_t cycle, int id) {
  core_slot_t *s = &slots[id];
  line_t *l = s->line;
  uint8_t val[LINE_BYTES];
  int idx;
  memcpy(val, latest(l)->val, LINE_BYTES);
  apply_store(val, s);
  idx = push_version(l, cycle, val, latest(l)->poison);
  s->committed = 1;
  stores_committed++;
  for (int j = 0; j < CORE_IDS; j++) {
    core_slot_t *o = &slots[j];
    if (!o->active || o->store || o->line != l) continue;
    if (o->seq > s->seq) {
      if (o->lower < idx) o->lower = idx;
    } else if (o->upper == INT_MAX) {
      o->upper = idx - 1;
    }
  }
}

static void print_line(const char *what, const uint8_t *val, int n) {
  printf("  %s:", what);
  for (int i = n - 1; i >= 0; i--) printf("%02x", val[i]);
  printf("\n");
}

/* SETUP */
WF_DPI void l2m_init(int verb, int seed) {
  for (int h = 0; h < HASH_SIZE; h++) {
    line_t *l = table[h];
    while (l) {
      line_t *n = l->next;
      free(l->ver);
      free(l);
      l = n;
    }
    table[h] = NULL;
  }
  memset(slots, 0, sizeof(slots));
  next_seq = 0;
  errors = 0;
  printed = 0;
  verbose = verb;
  all_errors_ok = 0;
  rng_state = (uint64_t)seed * 0x100000001b3ULL + 7;
  loads_checked = stores_committed = data_checked = other_stores = early_commits = 0;
}

WF_DPI int l2m_errors(void) { return errors; }

WF_DPI void l2m_summary(void) {
  printf("ref model: %lld loads checked, %lld stores committed (%lld seen in data before their "
         "response), %lld data transfers checked, %lld stores of other agents, %d errors\n",
         (long long)loads_checked, (long long)stores_committed, (long long)early_commits,
         (long long)data_checked, (long long)other_stores, errors);
}

/* A reset of the whole system: caches lose their lines, memory keeps its values. */
WF_DPI void l2m_reset(long long cycle) {
  for (int h = 0; h < HASH_SIZE; h++)
    for (line_t *l = table[h]; l; l = l->next) {
      push_version(l, cycle, l->mem, l->mem_poison);
      memset(l->copy_valid, 0, sizeof(l->copy_valid));
      l->last_seen = l->nver - 1;
    }
  memset(slots, 0, sizeof(slots));
  all_errors_ok = 0;
}

/* CORE PORT */
WF_DPI void l2m_core_accept(long long cycle, int id, int store, long long half_addr,
                            int strobe) {
  core_slot_t *s = &slots[id & (CORE_IDS - 1)];
  line_t *l = find_line((uint64_t)half_addr >> 1);
  if (s->active) fail("core id %d accepted while still outstanding", id);
  memset(s, 0, sizeof(*s));
  s->active = 1;
  s->store = store;
  s->line = l;
  s->half = (int)(half_addr & 1);
  s->strobe = (uint32_t)strobe;
  s->seq = next_seq++;
  s->accept_cycle = cycle;
  s->lower = l->nver - 1;
  s->upper = INT_MAX;
  if (store) {
    /* Every stored byte differs from the value it overwrites, so that a data transfer shows
       exactly which stores it contains. */
    uint8_t cur[LINE_BYTES];
    int ids[CORE_IDS];
    int n = pending_stores(l, ids);
    memcpy(cur, latest(l)->val, LINE_BYTES);
    for (int i = 0; i < n; i++)
      if (ids[i] != id) apply_store(cur, &slots[ids[i]]);
    for (int i = 0; i < HALF_BYTES; i++) {
      uint8_t b = rand_byte();
      if (b == cur[s->half * HALF_BYTES + i]) b ^= 0x5a;
      s->data[i] = b;
    }
  }
}

WF_DPI long long l2m_store_word(int id, int w) {
  uint64_t v;
  memcpy(&v, &slots[id & (CORE_IDS - 1)].data[w * 8], 8);
  return (long long)v;
}

WF_DPI int l2m_core_outstanding(void) {
  int n = 0;
  for (int id = 0; id < CORE_IDS; id++) n += slots[id].active;
  return n;
}

WF_DPI int l2m_core_response(long long cycle, int id, int error, long long d0, long long d1,
                             long long d2, long long d3) {
  core_slot_t *s = &slots[id & (CORE_IDS - 1)];
  line_t *l = s->line;
  int before = errors;
  uint8_t got[HALF_BYTES];
  uint64_t words[4] = {(uint64_t)d0, (uint64_t)d1, (uint64_t)d2, (uint64_t)d3};
  if (!s->active) {
    fail("cycle %lld: response for core id %d, which has no request outstanding", cycle, id);
    return errors - before;
  }
  for (int j = 0; j < CORE_IDS; j++)
    if (slots[j].active && j != id && slots[j].line == l && slots[j].seq < s->seq)
      fail("cycle %lld: core id %d (line %llx) completed before the older id %d to its line",
           cycle, id, (unsigned long long)l->addr, j);
  if (s->store) {
    int poisoned = latest(l)->poison;
    if (error && !poisoned && !l->error_ok && !all_errors_ok)
      fail("cycle %lld: STORE id %d to line %llx completed with an error", cycle, id,
           (unsigned long long)l->addr);
    if (!error && !s->committed) commit_store(cycle, id);
    s->active = 0;
    return errors - before;
  }
  memcpy(got, words, HALF_BYTES);
  loads_checked++;
  {
    int lo = s->lower > l->last_seen ? s->lower : l->last_seen;
    int hi = s->upper < l->nver - 1 ? s->upper : l->nver - 1;
    int match = -1;
    for (int v = lo; v <= hi && match < 0; v++) {
      version_t *ver = &l->ver[v];
      if (error ? ver->poison : (!ver->poison && !memcmp(&ver->val[s->half * HALF_BYTES], got,
                                                          HALF_BYTES)))
        match = v;
    }
    if (match < 0 && error && (l->error_ok || all_errors_ok)) match = lo <= hi ? lo : hi;
    if (match < 0) {
      fail("cycle %lld: LOAD id %d of line %llx half %d (accepted at cycle %lld) returned %s "
           "that the line never held between its versions %d and %d",
           cycle, id, (unsigned long long)l->addr, s->half, (long long)s->accept_cycle,
           error ? "an error" : "data", lo, hi);
      if (printed <= MAX_PRINT) {
        print_line("got     ", got, HALF_BYTES);
        if (hi >= 0 && hi < l->nver)
          print_line("expected", &l->ver[hi].val[s->half * HALF_BYTES], HALF_BYTES);
        if (hi >= 0 && hi < l->nver && l->ver[hi].poison) printf("  expected poison\n");
      }
    } else {
      l->last_seen = match;
    }
  }
  s->active = 0;
  return errors - before;
}

/* DATA THAT LEAVES THE L2 */
static uint8_t staged[LINE_BYTES];

WF_DPI void l2m_stage_word(int w, long long value) {
  uint64_t v = (uint64_t)value;
  memcpy(&staged[w * 8], &v, 8);
}

/* Both beats of a line sent by the L2 (forward, BINV data or writeback) must be the line's value
   in coherence order, with some oldest stores of the core that have not completed yet. Those
   stores are then in coherence order. Returns the number of stores found. */
WF_DPI int l2m_l2_data(long long cycle, long long addr, int poison, int clean) {
  line_t *l = find_line((uint64_t)addr);
  int ids[CORE_IDS];
  int n = pending_stores(l, ids);
  uint8_t cand[LINE_BYTES];
  int found = -1;
  data_checked++;
  if (latest(l)->poison) {
    if (!poison)
      fail("cycle %lld: line %llx left the L2 without poison, but it is poisoned", cycle,
           (unsigned long long)addr);
    return 0;
  }
  if (poison) {
    if (!l->error_ok)
      fail("cycle %lld: line %llx left the L2 poisoned, but it is not", cycle,
           (unsigned long long)addr);
    push_version(l, cycle, latest(l)->val, 1);
    return 0;
  }
  for (int k = n; k >= 0 && found < 0; k--) {
    memcpy(cand, latest(l)->val, LINE_BYTES);
    for (int i = 0; i < k; i++) apply_store(cand, &slots[ids[i]]);
    if (!memcmp(cand, staged, LINE_BYTES)) found = k;
  }
  if (found < 0) {
    fail("cycle %lld: line %llx left the L2 with data that is not its value in coherence order "
         "(with none to all %d stores of the core still outstanding)",
         cycle, (unsigned long long)addr, n);
    if (printed <= MAX_PRINT) {
      print_line("got     ", staged, LINE_BYTES);
      print_line("expected", latest(l)->val, LINE_BYTES);
    }
    return 0;
  }
  for (int i = 0; i < found; i++) {
    commit_store(cycle, ids[i]);
    early_commits++;
  }
  if (clean && (found > 0 || memcmp(latest(l)->val, l->mem, LINE_BYTES) || l->mem_poison))
    fail("cycle %lld: line %llx written back as clean (data_valid 0), but it differs from memory",
         cycle, (unsigned long long)addr);
  return found;
}

/* MEMORY */
WF_DPI long long l2m_mem_word(long long addr, int w) {
  uint64_t v;
  memcpy(&v, &find_line((uint64_t)addr)->mem[w * 8], 8);
  return (long long)v;
}

WF_DPI int l2m_mem_poison(long long addr) { return find_line((uint64_t)addr)->mem_poison; }

/* The home reads memory only when no agent holds the line dirty. */
WF_DPI void l2m_mem_read(long long cycle, long long addr) {
  line_t *l = find_line((uint64_t)addr);
  if (!l->mem_poison && !latest(l)->poison && memcmp(l->mem, latest(l)->val, LINE_BYTES)) {
    fail("cycle %lld: the home reads line %llx from memory, which is stale (a dirty owner "
         "answered without its data, or its writeback was lost)",
         cycle, (unsigned long long)addr);
    if (printed <= MAX_PRINT) {
      print_line("memory", l->mem, LINE_BYTES);
      print_line("latest", latest(l)->val, LINE_BYTES);
    }
  }
}

WF_DPI void l2m_mem_write_latest(long long addr) {
  line_t *l = find_line((uint64_t)addr);
  memcpy(l->mem, latest(l)->val, LINE_BYTES);
  l->mem_poison = latest(l)->poison;
}

/* The home gives out memory data marked poisoned, so the line's value is lost from here on. */
WF_DPI void l2m_poison_line(long long cycle, long long addr) {
  line_t *l = find_line((uint64_t)addr);
  l->mem_poison = 1;
  push_version(l, cycle, latest(l)->val, 1);
}

WF_DPI void l2m_allow_error(long long addr, int on) { find_line((uint64_t)addr)->error_ok = on; }

/* In fail-stop every request that was not performed completes with an error. */
WF_DPI void l2m_allow_all_errors(int on) { all_errors_ok = on; }

/* OTHER AGENTS */
WF_DPI void l2m_copy_from_mem(long long cycle, long long addr, int agent) {
  line_t *l = find_line((uint64_t)addr);
  l2m_mem_read(cycle, addr);
  memcpy(l->copy[agent], l->mem, LINE_BYTES);
  l->copy_poison[agent] = l->mem_poison;
  l->copy_valid[agent] = 1;
}

WF_DPI void l2m_copy_from_latest(long long addr, int agent) {
  line_t *l = find_line((uint64_t)addr);
  memcpy(l->copy[agent], latest(l)->val, LINE_BYTES);
  l->copy_poison[agent] = latest(l)->poison;
  l->copy_valid[agent] = 1;
}

WF_DPI void l2m_copy_from_copy(long long addr, int agent, int from) {
  line_t *l = find_line((uint64_t)addr);
  memcpy(l->copy[agent], l->copy[from], LINE_BYTES);
  l->copy_poison[agent] = l->copy_poison[from];
  l->copy_valid[agent] = l->copy_valid[from];
}

WF_DPI void l2m_copy_drop(long long addr, int agent) {
  find_line((uint64_t)addr)->copy_valid[agent] = 0;
}

WF_DPI long long l2m_copy_word(long long addr, int agent, int w) {
  uint64_t v;
  memcpy(&v, &find_line((uint64_t)addr)->copy[agent][w * 8], 8);
  return (long long)v;
}

WF_DPI int l2m_copy_poison(long long addr, int agent) {
  return find_line((uint64_t)addr)->copy_poison[agent];
}

/* An agent that hands on or writes back its copy holds the line's latest value. */
WF_DPI void l2m_copy_check(long long cycle, long long addr, int agent) {
  line_t *l = find_line((uint64_t)addr);
  if (!l->copy_valid[agent])
    fail("cycle %lld: agent %d hands on line %llx without a copy", cycle, agent,
         (unsigned long long)addr);
  else if (!latest(l)->poison && memcmp(l->copy[agent], latest(l)->val, LINE_BYTES))
    fail("cycle %lld: agent %d holds a stale copy of line %llx", cycle, agent,
         (unsigned long long)addr);
}

WF_DPI void l2m_copy_writeback(long long cycle, long long addr, int agent) {
  line_t *l = find_line((uint64_t)addr);
  l2m_copy_check(cycle, addr, agent);
  memcpy(l->mem, l->copy[agent], LINE_BYTES);
  l->mem_poison = l->copy_poison[agent];
}

/* A store of an owner played by the testbench. Its bytes differ from the value they overwrite
   and from the bytes of the core's outstanding stores, so that the two stay apart. */
WF_DPI void l2m_other_store(long long cycle, long long addr, int agent) {
  line_t *l = find_line((uint64_t)addr);
  int ids[CORE_IDS];
  int n = pending_stores(l, ids);
  int first = rand_byte() % LINE_BYTES;
  int count = 1 + rand_byte() % 24;
  uint8_t val[LINE_BYTES];
  l2m_copy_check(cycle, addr, agent);
  memcpy(val, latest(l)->val, LINE_BYTES);
  for (int c = 0; c < count; c++) {
    int i = (first + c * 5) % LINE_BYTES;
    uint8_t b = rand_byte();
    for (int tries = 0; tries < 8; tries++) {
      int clash = b == val[i];
      for (int p = 0; p < n; p++) {
        core_slot_t *s = &slots[ids[p]];
        int j = i - s->half * HALF_BYTES;
        if (j >= 0 && j < HALF_BYTES && (s->strobe >> j & 1) && s->data[j] == b) clash = 1;
      }
      if (!clash) break;
      b = rand_byte();
    }
    val[i] = b;
  }
  push_version(l, cycle, val, latest(l)->poison);
  memcpy(l->copy[agent], val, LINE_BYTES);
  other_stores++;
}

WF_DPI long long l2m_latest_word(long long addr, int w) {
  uint64_t v;
  memcpy(&v, &latest(find_line((uint64_t)addr))->val[w * 8], 8);
  return (long long)v;
}

WF_DPI int l2m_latest_poison(long long addr) {
  return latest(find_line((uint64_t)addr))->poison;
}
