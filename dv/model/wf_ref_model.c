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

/* STATES AND OPCODES */
enum { ST_I, ST_S, ST_E, ST_O, ST_M };
enum { GR_I, GR_S, GR_E, GR_M };
enum { OP_GETS, OP_GETX, OP_UPG, OP_PUTX };
enum { SNP_FWD_S, SNP_FWD_X, SNP_INV, SNP_BINV, SNP_QUERY };
enum {
  RSP_ACK,
  RSP_FWDED,
  RSP_NODATA,
  RSP_BINV_DATA,
  RSP_QRY_I,
  RSP_QRY_S,
  RSP_QRY_E,
  RSP_QRY_O,
  RSP_QRY_M,
  RSP_COMP_ACK
};
enum { RSPO_COMP, RSPO_COMP_UPG, RSPO_WB_GO, RSPO_WB_STALE, RSPO_WB_ERR, RSPO_DAT };
enum { DIR_S, DIR_EM, DIR_O };
enum { CPL_DAT, CPL_FWD, CPL_COMP_UPG, CPL_WB_GO, CPL_WB_STALE, CPL_ERR_DAT, CPL_WB_ERR };
enum { PH_ARRIVED, PH_STARTED, PH_COMPLETED, PH_RELEASED };
enum { SRC_MEM, SRC_FWD, SRC_UPG };

#define MAX_AGENTS 64
#define MAX_TXN 256
#define MAX_HTAG 1024
#define MAX_PRINT 40

/* PROTOCOL TABLE ROWS */
enum {
  ROW_GETS_MISS,
  ROW_GETS_S,
  ROW_GETS_OWNR_E,
  ROW_GETS_OWNR_S,
  ROW_GETS_EM_X,
  ROW_GETS_O_X,
  ROW_GETX_MISS,
  ROW_GETX_S,
  ROW_GETX_EM_R,
  ROW_GETX_O_R,
  ROW_GETX_EM_X,
  ROW_GETX_O_X,
  ROW_UPG_MISS,
  ROW_UPG_S_EXACT,
  ROW_UPG_S_NOT,
  ROW_UPG_EM_R,
  ROW_UPG_O_R,
  ROW_UPG_O_SHARER,
  ROW_UPG_EM_X,
  ROW_UPG_O_X,
  ROW_PUTX_MISS,
  ROW_PUTX_S,
  ROW_PUTX_EM_R,
  ROW_PUTX_O_R,
  ROW_PUTX_EM_X,
  ROW_PUTX_O_X,
  ROW_ERR_READ,
  ROW_ERR_PUTX,
  ROW_BINV,
  ROW_VICTIM_RACE,
  ROW_ERR_FAILED,
  NUM_ROWS
};

static const char *row_names[NUM_ROWS] = {
    "gets_miss", "gets_s",      "gets_ownr_e", "gets_ownr_s", "gets_em_x",    "gets_o_x",
    "getx_miss", "getx_s",      "getx_em_r",   "getx_o_r",    "getx_em_x",    "getx_o_x",
    "upg_miss",  "upg_s_exact", "upg_s_not",   "upg_em_r",    "upg_o_r",      "upg_o_sharer",
    "upg_em_x",  "upg_o_x",     "putx_miss",   "putx_s",      "putx_em_r",    "putx_o_r",
    "putx_em_x", "putx_o_x",    "err_read",    "err_putx",    "binv",        "victim_race",
    "err_failed"};

static const char *op_names[8] = {"GETS", "GETX", "UPG", "PUTX", "RSV4", "RSV5", "RSV6", "RSV7"};
static const char *st_names[5] = {"I", "S", "E", "O", "M"};
static const char *gr_names[4] = {"I", "S", "E", "M"};
static const char *cpl_names[7] = {"DAT", "FWD", "COMP_UPG", "WB_GO", "WB_STALE", "ERR_DAT", "WB_ERR"};
static const char *rspo_names[6] = {"COMP", "COMP_UPG", "WB_GO", "WB_STALE", "WB_ERR", "DAT"};

typedef struct req_s req_t;
typedef struct binv_s binv_t;
typedef struct query_s query_t;

typedef struct line_s {
  uint64_t addr;
  struct line_s *next;
  /* values in coherence order */
  uint64_t *hist;
  int nhist, cap;
  int mem_idx;
  int mem_poison;
  int mem_write_failed; /* the last write of the line failed, memory holds older data */
  int poison_allowed;
  int last_read_valid;
  uint64_t last_read_token;
  int wb_late; /* writeback data came at least one bound after WB_GO */
  int last_read_poison;
  /* agent copies */
  uint8_t st[MAX_AGENTS];
  uint8_t poi[MAX_AGENTS];
  uint64_t tok[MAX_AGENTS];
  /* predicted filter entry */
  int dir_valid, dir_state, dir_owner, dir_coarse;
  int dir_unknown; /* state word damaged, holders to be rebuilt by QUERY */
  int dir_lost;    /* tag lost with its way, covered by broadcast */
  int query_done;  /* a QUERY rebuilt the entry for the next lookup */
  uint64_t dir_exact;
  uint32_t dir_groups;
  /* serialization */
  req_t *waiting; /* arrived, not started, oldest first */
  req_t *active;
  long last_release;
  binv_t *binv;
  long binv_done;
  long binv_started;
} line_t;

struct req_s {
  int agent, op, txn, misrouted;
  uint64_t line;
  line_t *ln;
  int phase;
  long arrive, start, complete;
  int row, exp_fwd_op, exp_fwd_agent, exp_cpl, exp_grant;
  uint64_t exp_inv;
  int fwd_seen, fwd_result;
  uint64_t inv_seen, snooped, responded;
  long last_resp;
  int snp_htag, cpl_htag, beats, dat_poison, dat_grant;
  int dead;          /* the requester has failed, no COMP_ACK follows */
  int must_err;      /* read that reached the home after FAILED showed its agent */
  int fail_err;      /* error completion of a read from a failed agent */
  int bypassed;      /* a later request of the line started first */
  int expect_poison; /* the owner failed, memory data must come poisoned */
  uint64_t dat_token;
  req_t *next;
  req_t *line_next;
};

struct binv_s {
  line_t *ln;
  uint64_t mask, responded;
  int htag, data_beats_expected, data_beats;
  long start, last_event;
};

struct query_s {
  line_t *ln;
  uint64_t mask, responded, holders;
  int owner, owner_dirty, htag;
};

typedef struct {
  int kind; /* 0 none, 1 request, 2 back-invalidation, 3 query */
  req_t *req;
  binv_t *binv;
  query_t *qry;
} hmap_t;

/* MODEL STATE */
static int num_agents = 16, large_build = 0, slice_id = 0, sf_sets = 1024, sf_ways = 8;
static int verbose = 0;
static long errors = 0;
static long printed = 0;
static long row_count[NUM_ROWS];
static line_t **table = NULL;
static size_t table_size = 0, table_used = 0;
static req_t *by_agent_txn[MAX_AGENTS][MAX_TXN];
static hmap_t snp_map[MAX_HTAG];
static req_t *cpl_map[MAX_HTAG];
static int dat_in_seen[MAX_HTAG];
static uint64_t dat_in_token[MAX_HTAG];
static int dat_in_poison[MAX_HTAG], dat_in_valid[MAX_HTAG], dat_in_src[MAX_HTAG];
static long open_requests = 0, open_binvs = 0, open_queries = 0;
static uint64_t dead_mask = 0;
static uint64_t failed_mask = 0; /* agents the testbench has seen in FAILED */
static long wait_bound = 0;      /* SNP_TIMEOUT as written, 0 for none */
static long fail_reads_err = 0, fail_reads_served = 0, fail_reads_required = 0;
static long silent_victims = 0; /* victims of failed holders, written poisoned without BINV */
static int recovery_any = 0;    /* filter errors land where the testbench cannot tell */
static int damage_injected = 0; /* an uncorrectable error may be found by a debug read */
static int *lost_ways = NULL;   /* LOST ways per set */
static char *bcast_sets = NULL; /* a debug read found the set in broadcast mode */
static char *inj_sets = NULL;   /* sets that a row write may have taken while injection was armed */
static int inj_armed = 0;
static long query_known = 0, query_broadcast = 0, query_inj_set = 0, query_anywhere = 0;

static void fail(long cycle, uint64_t line, const char *fmt, ...) {
  va_list ap;
  errors++;
  if (printed >= MAX_PRINT) return;
  printed++;
  printf("MODEL-ERROR cycle %ld line 0x%011llx: ", cycle, (unsigned long long)line);
  va_start(ap, fmt);
  vprintf(fmt, ap);
  va_end(ap);
  printf("\n");
  fflush(stdout);
}

static void note(const char *fmt, ...) {
  va_list ap;
  if (!verbose) return;
  printf("model: ");
  va_start(ap, fmt);
  vprintf(fmt, ap);
  va_end(ap);
  printf("\n");
}

static uint64_t init_token(uint64_t line) {
  return (0x1FULL << 56) | ((line & ((1ULL << 42) - 1)) << 8) | 0x3CULL;
}

static int popcount64(uint64_t x) {
  int n = 0;
  while (x) {
    x &= x - 1;
    n++;
  }
  return n;
}

static uint64_t bit(int agent) { return 1ULL << agent; }

static uint64_t all_agents(void) {
  return num_agents >= 64 ? ~0ULL : (1ULL << num_agents) - 1;
}

static int set_bits(void) {
  int b = 0;
  while ((1 << b) < sf_sets) b++;
  return b;
}

static int line_set(uint64_t line) { return (int)((line >> 5) & (uint64_t)(sf_sets - 1)); }

static uint64_t line_tag(uint64_t line) {
  int tag_bits = 37 - set_bits();
  return (line >> (5 + set_bits())) & ((1ULL << tag_bits) - 1);
}

static uint64_t live(uint64_t mask) { return mask & ~dead_mask; }

/* A request from an agent that has stopped answering may reach admission before or after the
   home fails the agent, so either the normal completion or the error completion is taken. */
static int fail_read(req_t *q) { return !q->misrouted && (q->dead || q->must_err); }

static int agent_failed(int agent) { return (int)(((dead_mask | failed_mask) >> agent) & 1); }

/* A writeback-data wait of the line is open, so its expiry may write the line poisoned. */
static int wb_wait_open(line_t *l) {
  for (int h = 0; h < MAX_HTAG; h++)
    if (cpl_map[h] && cpl_map[h]->ln == l && cpl_map[h]->exp_cpl == CPL_WB_GO) return 1;
  return 0;
}

/* LINE TABLE */
static size_t hash_line(uint64_t a) { return (size_t)((a * 0x9E3779B97F4A7C15ULL) >> 20); }

static void table_grow(void) {
  size_t new_size = table_size ? table_size * 2 : 4096;
  line_t **t = (line_t **)calloc(new_size, sizeof(line_t *));
  for (size_t i = 0; i < table_size; i++) {
    line_t *l = table[i];
    while (l) {
      line_t *n = l->next;
      size_t h = hash_line(l->addr) & (new_size - 1);
      l->next = t[h];
      t[h] = l;
      l = n;
    }
  }
  free(table);
  table = t;
  table_size = new_size;
}

static line_t *find_line(uint64_t a, int create) {
  if (!table_size) table_grow();
  size_t h = hash_line(a) & (table_size - 1);
  for (line_t *l = table[h]; l; l = l->next)
    if (l->addr == a) return l;
  if (!create) return NULL;
  if (table_used * 2 > table_size) {
    table_grow();
    h = hash_line(a) & (table_size - 1);
  }
  line_t *l = (line_t *)calloc(1, sizeof(line_t));
  l->addr = a;
  l->cap = 8;
  l->hist = (uint64_t *)malloc(sizeof(uint64_t) * l->cap);
  l->hist[0] = init_token(a);
  l->nhist = 1;
  l->last_release = -1;
  l->binv_done = -1;
  l->binv_started = -1;
  l->next = table[h];
  table[h] = l;
  table_used++;
  return l;
}

static uint64_t latest(line_t *l) { return l->hist[l->nhist - 1]; }

static int hist_index(line_t *l, uint64_t token) {
  for (int i = l->nhist - 1; i >= 0; i--)
    if (l->hist[i] == token) return i;
  return -1;
}

/* SHARER FIELD */
static uint64_t dir_expand(line_t *l) {
  if (!l->dir_coarse) return l->dir_exact;
  uint64_t m = 0;
  for (int g = 0; g < 16; g++)
    if (l->dir_groups & (1u << g)) m |= 0xFULL << (4 * g);
  return m & all_agents();
}

static int dir_listed_exact(line_t *l, int agent) {
  return !l->dir_coarse && ((l->dir_exact >> agent) & 1);
}

static void dir_add(line_t *l, int agent) {
  if (l->dir_coarse) {
    l->dir_groups |= 1u << (agent / 4);
    return;
  }
  l->dir_exact |= bit(agent);
  if (large_build && popcount64(l->dir_exact) > 4) {
    l->dir_coarse = 1;
    l->dir_groups = 0;
    for (int a = 0; a < 64; a++)
      if ((l->dir_exact >> a) & 1) l->dir_groups |= 1u << (a / 4);
    l->dir_exact = 0;
  }
}

static void dir_clear_sharers(line_t *l) {
  l->dir_coarse = 0;
  l->dir_exact = 0;
  l->dir_groups = 0;
}

static int dir_has_sharers(line_t *l) { return l->dir_coarse ? l->dir_groups != 0 : l->dir_exact != 0; }

/* A failed agent listed as owner may have held the line dirty, so the line may come back poisoned. */
static void dir_owner_failed(line_t *l) {
  if (l->dir_valid && l->dir_state != DIR_S && ((dead_mask >> l->dir_owner) & 1)) l->poison_allowed = 1;
}

/* AGENT COPIES */
static void check_swmr(line_t *l, long cycle) {
  int writers = 0, owners = 0, valid = 0;
  for (int a = 0; a < num_agents; a++) {
    int s = l->st[a];
    if (s == ST_M || s == ST_E) writers++;
    if (s == ST_O) owners++;
    if (s != ST_I) valid++;
  }
  if (writers > 1 || (writers == 1 && valid > 1) || owners > 1) {
    char buf[160];
    int n = 0;
    for (int a = 0; a < num_agents && n < 150; a++)
      if (l->st[a] != ST_I) n += snprintf(buf + n, sizeof(buf) - n, " a%d:%s", a, st_names[l->st[a]]);
    buf[n] = 0;
    fail(cycle, l->addr, "single writer or multiple readers violated:%s", buf);
  }
}

static void check_copy_value(line_t *l, int agent, long cycle, const char *what) {
  if (l->st[agent] == ST_I || l->poi[agent]) return;
  if (l->tok[agent] != latest(l))
    fail(cycle, l->addr, "%s: agent %d holds %s value 0x%016llx, last store is 0x%016llx", what, agent,
         st_names[l->st[agent]], (unsigned long long)l->tok[agent], (unsigned long long)latest(l));
}

/* REQUEST LOOKUP */
static req_t *find_open(int agent, int txn) {
  for (req_t *r = by_agent_txn[agent][txn]; r; r = r->next)
    if (r->phase < PH_COMPLETED) return r;
  return NULL;
}

static req_t *find_completing(int agent, int txn) {
  for (req_t *r = by_agent_txn[agent][txn]; r; r = r->next)
    if (r->phase == PH_COMPLETED && r->beats < 2 && r->exp_cpl >= 0) return r;
  return NULL;
}

static void unlink_req(req_t *q) {
  req_t **p = &by_agent_txn[q->agent][q->txn];
  while (*p) {
    if (*p == q) {
      *p = q->next;
      break;
    }
    p = &(*p)->next;
  }
}

static void unlink_waiting(req_t *q) {
  if (!q->ln) return;
  req_t **p = &q->ln->waiting;
  while (*p) {
    if (*p == q) {
      *p = q->line_next;
      break;
    }
    p = &(*p)->line_next;
  }
}

static void release(req_t *q, long cycle) {
  if (q->phase == PH_RELEASED) return;
  unlink_waiting(q);
  q->phase = PH_RELEASED;
  if (q->ln && q->ln->active == q) {
    q->ln->active = NULL;
    q->ln->last_release = cycle;
  }
  if (q->cpl_htag >= 0 && cpl_map[q->cpl_htag] == q) cpl_map[q->cpl_htag] = NULL;
  if (q->snp_htag >= 0 && snp_map[q->snp_htag].req == q) snp_map[q->snp_htag].kind = 0;
  unlink_req(q);
  open_requests--;
  note("c%ld release a%d txn %d %s", cycle, q->agent, q->txn, op_names[q->op]);
  free(q);
}

/* PROTOCOL TABLE */
static void expect(req_t *q, int row, int fwd_op, int fwd_agent, uint64_t inv, int cpl, int grant) {
  q->row = row;
  q->exp_fwd_op = fwd_op;
  q->exp_fwd_agent = fwd_agent;
  q->exp_inv = inv & all_agents();
  q->exp_cpl = cpl;
  q->exp_grant = grant;
  row_count[row]++;
}

static void lookup(req_t *q) {
  line_t *l = q->ln;
  int r = q->agent;
  uint64_t rb = bit(r);
  if (q->misrouted) {
    if (q->op == OP_PUTX)
      expect(q, ROW_ERR_PUTX, -1, 0, 0, CPL_WB_ERR, GR_I);
    else
      expect(q, ROW_ERR_READ, -1, 0, 0, CPL_ERR_DAT, GR_I);
    return;
  }
  int hit = l->dir_valid;
  int st = l->dir_state;
  int owned = hit && (st == DIR_EM || st == DIR_O);
  int owner_r = owned && l->dir_owner == r;
  uint64_t sh = hit ? dir_expand(l) : 0;
  int op = q->op;

  if (op == OP_UPG) {
    int exact = hit && (owner_r || dir_listed_exact(l, r));
    if (exact) {
      uint64_t others = sh | (owned ? bit(l->dir_owner) : 0);
      int row = st == DIR_S ? ROW_UPG_S_EXACT : owner_r ? (st == DIR_EM ? ROW_UPG_EM_R : ROW_UPG_O_R) : ROW_UPG_O_SHARER;
      expect(q, row, -1, 0, others & ~rb, CPL_COMP_UPG, GR_M);
      l->dir_state = DIR_EM;
      l->dir_owner = r;
      dir_clear_sharers(l);
      return;
    }
  }
  switch (op) {
    case OP_GETS:
      if (!hit) {
        expect(q, ROW_GETS_MISS, -1, 0, 0, CPL_DAT, GR_E);
        l->dir_valid = 1;
        l->dir_state = DIR_EM;
        l->dir_owner = r;
        dir_clear_sharers(l);
      } else if (st == DIR_S) {
        expect(q, ROW_GETS_S, -1, 0, 0, CPL_DAT, GR_S);
        dir_add(l, r);
      } else if (owner_r) {
        if (!dir_has_sharers(l)) {
          expect(q, ROW_GETS_OWNR_E, -1, 0, 0, CPL_DAT, GR_E);
          l->dir_state = DIR_EM;
        } else {
          expect(q, ROW_GETS_OWNR_S, -1, 0, 0, CPL_DAT, GR_S);
          l->dir_state = DIR_S;
          dir_add(l, r);
        }
      } else {
        expect(q, st == DIR_EM ? ROW_GETS_EM_X : ROW_GETS_O_X, SNP_FWD_S, l->dir_owner, 0, CPL_FWD, GR_S);
        l->dir_state = DIR_O;
        dir_add(l, r);
      }
      break;
    case OP_GETX:
    case OP_UPG: {
      int upg = op == OP_UPG;
      if (!hit) {
        expect(q, upg ? ROW_UPG_MISS : ROW_GETX_MISS, -1, 0, 0, CPL_DAT, GR_M);
        l->dir_valid = 1;
      } else if (st == DIR_S || owner_r) {
        int row = upg ? ROW_UPG_S_NOT : st == DIR_S ? ROW_GETX_S : st == DIR_EM ? ROW_GETX_EM_R : ROW_GETX_O_R;
        expect(q, row, -1, 0, sh & ~rb, CPL_DAT, GR_M);
      } else {
        int x = l->dir_owner;
        int row = upg ? (st == DIR_EM ? ROW_UPG_EM_X : ROW_UPG_O_X) : (st == DIR_EM ? ROW_GETX_EM_X : ROW_GETX_O_X);
        expect(q, row, SNP_FWD_X, x, sh & ~rb & ~bit(x), CPL_FWD, GR_M);
      }
      l->dir_state = DIR_EM;
      l->dir_owner = r;
      dir_clear_sharers(l);
      break;
    }
    case OP_PUTX:
      if (owner_r) {
        expect(q, st == DIR_EM ? ROW_PUTX_EM_R : ROW_PUTX_O_R, -1, 0, 0, CPL_WB_GO, GR_I);
        if (st == DIR_EM) {
          l->dir_valid = 0;
          dir_clear_sharers(l);
        } else {
          l->dir_state = DIR_S;
        }
      } else {
        int row = !hit ? ROW_PUTX_MISS : st == DIR_S ? ROW_PUTX_S : st == DIR_EM ? ROW_PUTX_EM_X : ROW_PUTX_O_X;
        expect(q, row, -1, 0, 0, CPL_WB_STALE, GR_I);
      }
      break;
    default:
      break;
  }
}

static void start(req_t *q, long cycle) {
  line_t *l = q->ln;
  q->phase = PH_STARTED;
  q->start = cycle;
  if (l) {
    if (l->active && l->active != q)
      fail(cycle, l->addr, "%s from agent %d (txn %d) started while %s from agent %d (txn %d) still holds the line",
           op_names[q->op], q->agent, q->txn, op_names[l->active->op], l->active->agent, l->active->txn);
    if (l->last_release >= cycle)
      fail(cycle, l->addr, "%s from agent %d started in the cycle of the previous release", op_names[q->op], q->agent);
    if (l->binv)
      fail(cycle, l->addr, "%s from agent %d started while the back-invalidation of the line is in flight",
           op_names[q->op], q->agent);
    else if (l->binv_done >= cycle)
      fail(cycle, l->addr, "%s from agent %d started in the cycle its back-invalidation ended", op_names[q->op], q->agent);
    if (l->dir_unknown && !recovery_any)
      fail(cycle, l->addr, "%s from agent %d served from an UNKNOWN entry without a QUERY", op_names[q->op], q->agent);
    else if ((l->dir_lost || (lost_ways && lost_ways[line_set(l->addr)] && !l->dir_valid)) && !l->query_done &&
             !recovery_any)
      fail(cycle, l->addr, "%s from agent %d missed in a set with a LOST way without a QUERY", op_names[q->op],
           q->agent);
    l->query_done = 0;
    l->wb_late = 0;
    if (l->binv_done >= 0 && l->binv_done >= l->binv_started && q->arrive <= l->binv_started) row_count[ROW_VICTIM_RACE]++;
    /* Each class keeps arrival order; a PUTX may pass reads stalled in the other class. A read
       from a failed agent may have had its error completion at admission, so passing it is an
       error only if it is later served normally. */
    for (req_t *w = l->waiting; w && w != q; w = w->line_next)
      if ((w->op == OP_PUTX) == (q->op == OP_PUTX)) {
        if (fail_read(w)) {
          w->bypassed = 1;
          continue;
        }
        fail(cycle, l->addr, "%s from agent %d (arrived cycle %ld) served before %s from agent %d (arrived cycle %ld)",
             op_names[q->op], q->agent, q->arrive, op_names[w->op], w->agent, w->arrive);
        break;
      }
    if (q->bypassed)
      fail(cycle, l->addr, "%s from agent %d (arrived cycle %ld) served normally after a later request of the line",
           op_names[q->op], q->agent, q->arrive);
    unlink_waiting(q);
    l->active = q;
  }
  if (q->must_err)
    fail(cycle, q->line, "%s from agent %d txn %d served normally, it arrived after FAILED showed the agent",
         op_names[q->op], q->agent, q->txn);
  else if (fail_read(q))
    fail_reads_served++;
  lookup(q);
  if (l) dir_owner_failed(l);
  note("c%ld start a%d txn %d %s line 0x%llx row %s fwd %d->%d inv 0x%llx cpl %s grant %s", cycle, q->agent, q->txn,
       op_names[q->op], (unsigned long long)q->line, row_names[q->row], q->exp_fwd_op, q->exp_fwd_agent,
       (unsigned long long)q->exp_inv, cpl_names[q->exp_cpl], gr_names[q->exp_grant]);
}

/* DPI: CONTROL */
WF_DPI void ref_init(int agents, int large, int slice, int sets, int ways, int verb) {
  num_agents = agents;
  large_build = large;
  slice_id = slice;
  sf_sets = sets;
  sf_ways = ways;
  verbose = verb;
  free(lost_ways);
  lost_ways = (int *)calloc((size_t)sets, sizeof(int));
  free(bcast_sets);
  bcast_sets = (char *)calloc((size_t)sets, 1);
  free(inj_sets);
  inj_sets = (char *)calloc((size_t)sets, 1);
}

WF_DPI void ref_reset(void) {
  for (size_t i = 0; i < table_size; i++) {
    line_t *l = table[i];
    while (l) {
      line_t *n = l->next;
      free(l->hist);
      free(l);
      l = n;
    }
    table[i] = NULL;
  }
  table_used = 0;
  for (int a = 0; a < MAX_AGENTS; a++)
    for (int t = 0; t < MAX_TXN; t++) {
      req_t *r = by_agent_txn[a][t];
      while (r) {
        req_t *n = r->next;
        free(r);
        r = n;
      }
      by_agent_txn[a][t] = NULL;
    }
  for (int h = 0; h < MAX_HTAG; h++) {
    if (snp_map[h].kind == 2) free(snp_map[h].binv);
    if (snp_map[h].kind == 3) free(snp_map[h].qry);
    snp_map[h].kind = 0;
    cpl_map[h] = NULL;
    dat_in_seen[h] = 0;
  }
  open_requests = 0;
  open_binvs = 0;
  open_queries = 0;
  dead_mask = 0;
  failed_mask = 0;
  wait_bound = 0;
  fail_reads_err = fail_reads_served = fail_reads_required = 0;
  silent_victims = 0;
  if (lost_ways) memset(lost_ways, 0, sizeof(int) * (size_t)sf_sets);
  if (bcast_sets) memset(bcast_sets, 0, (size_t)sf_sets);
  if (inj_sets) memset(inj_sets, 0, (size_t)sf_sets);
  inj_armed = 0;
  query_known = query_broadcast = query_inj_set = query_anywhere = 0;
}

WF_DPI int ref_errors(void) { return (int)errors; }

WF_DPI int ref_row_count(int row) { return row >= 0 && row < NUM_ROWS ? (int)row_count[row] : 0; }

WF_DPI int ref_row_index(const char *name) {
  for (int i = 0; i < NUM_ROWS; i++)
    if (!strcmp(name, row_names[i])) return i;
  return -1;
}

WF_DPI void ref_print_rows(void) {
  printf("protocol rows:");
  for (int i = 0; i < NUM_ROWS; i++) printf(" %s=%ld", row_names[i], row_count[i]);
  printf("\n");
}

WF_DPI void ref_print_queries(void) {
  if (query_known + query_broadcast + query_inj_set + query_anywhere) {
    long sets = 0;
    for (int i = 0; i < sf_sets; i++) sets += inj_sets[i];
    printf("QUERY broadcasts accepted: %ld for known UNKNOWN entries, %ld for misses in broadcast mode, "
           "%ld in the %ld sets written while injection was armed, %ld with damage anywhere\n",
           query_known, query_broadcast, query_inj_set, sets, query_anywhere);
  }
}

WF_DPI int ref_open(void) { return (int)(open_requests + open_binvs + open_queries); }

/* DPI: AGENT SIDE */
WF_DPI void ref_state(long long cycle, int agent, long long line, int state) {
  line_t *l = find_line((uint64_t)line, 1);
  l->st[agent] = (uint8_t)state;
  if (state == ST_I) l->poi[agent] = 0;
  check_swmr(l, cycle);
  check_copy_value(l, agent, cycle, "state change");
}

WF_DPI void ref_install(long long cycle, int agent, long long line, int grant, long long token, int poison, int src) {
  line_t *l = find_line((uint64_t)line, 1);
  int st = grant == GR_M ? ST_M : grant == GR_E ? ST_E : grant == GR_S ? ST_S : ST_I;
  for (int a = 0; a < num_agents; a++) {
    if (a == agent || l->st[a] == ST_I) continue;
    if (st == ST_M || st == ST_E || l->st[a] == ST_M || l->st[a] == ST_E)
      fail(cycle, l->addr, "grant %s to agent %d while agent %d holds %s", gr_names[grant], agent, a, st_names[l->st[a]]);
  }
  if (src == SRC_UPG) {
    if (l->st[agent] != ST_S && l->st[agent] != ST_O)
      fail(cycle, l->addr, "COMP_UPG to agent %d which holds %s", agent, st_names[l->st[agent]]);
  } else if (!poison && (uint64_t)token != latest(l)) {
    fail(cycle, l->addr, "load by agent %d (grant %s, from %s) returned 0x%016llx, last store is 0x%016llx", agent,
         gr_names[grant], src == SRC_MEM ? "memory" : "forward", (unsigned long long)token,
         (unsigned long long)latest(l));
  }
  l->st[agent] = (uint8_t)st;
  if (src != SRC_UPG) {
    l->tok[agent] = (uint64_t)token;
    l->poi[agent] = (uint8_t)(poison != 0);
  }
  if (st == ST_I) l->poi[agent] = 0;
}

WF_DPI void ref_store(long long cycle, int agent, long long line, long long token) {
  line_t *l = find_line((uint64_t)line, 1);
  if (l->st[agent] != ST_M) fail(cycle, l->addr, "store by agent %d in state %s", agent, st_names[l->st[agent]]);
  check_swmr(l, cycle);
  if (l->nhist == l->cap) {
    l->cap *= 2;
    l->hist = (uint64_t *)realloc(l->hist, sizeof(uint64_t) * l->cap);
  }
  l->hist[l->nhist++] = (uint64_t)token;
  l->tok[agent] = (uint64_t)token;
  l->poi[agent] = 0;
}

WF_DPI void ref_poison_copy(long long cycle, int agent, long long line) {
  line_t *l = find_line((uint64_t)line, 1);
  if (l->st[agent] != ST_M) fail(cycle, l->addr, "poison of agent %d copy in state %s", agent, st_names[l->st[agent]]);
  l->poi[agent] = 1;
}

WF_DPI void ref_copy_send(long long cycle, int agent, long long line, long long token, int poison) {
  line_t *l = find_line((uint64_t)line, 1);
  if (l->poi[agent] != (poison != 0) || (!poison && l->tok[agent] != (uint64_t)token))
    fail(cycle, l->addr, "agent %d sent data 0x%016llx poison %d that differs from its copy", agent,
         (unsigned long long)token, poison);
  if (poison) l->poison_allowed = 1;
}

WF_DPI void ref_mem_poison(long long line) {
  line_t *l = find_line((uint64_t)line, 1);
  l->mem_poison = 1;
  l->poison_allowed = 1;
}

/* A failed write leaves older data in memory, so the line may only be read poisoned until a
   poisoned rewrite of it is accepted. */
WF_DPI void ref_mem_write_error(long long cycle, long long line) {
  line_t *l = find_line((uint64_t)line, 1);
  note("c%lld mem write 0x%llx failed", cycle, line);
  l->poison_allowed = 1;
  l->mem_write_failed = 1;
}

/* DPI: MEMORY */
WF_DPI void ref_mem_read(long long cycle, long long line, long long token, int poison) {
  line_t *l = find_line((uint64_t)line, 1);
  l->last_read_valid = 1;
  l->last_read_token = (uint64_t)token;
  l->last_read_poison = poison;
  note("c%lld mem read 0x%llx token %016llx poison %d", cycle, line, token, poison);
  if (l->mem_write_failed && !poison)
    fail(cycle, l->addr, "memory read returned data 0x%016llx without poison after a failed write of the line",
         (unsigned long long)token);
}

WF_DPI void ref_mem_write(long long cycle, long long line, long long token, int poison) {
  line_t *l = find_line((uint64_t)line, 1);
  note("c%lld mem write 0x%llx token %016llx poison %d", cycle, line, token, poison);
  if (poison) {
    if (!l->poison_allowed && !l->wb_late && !wb_wait_open(l))
      fail(cycle, l->addr, "memory write with poison, no poisoned data or error reached the line");
    l->mem_poison = 1;
    l->mem_write_failed = 0;
    /* A victim whose holders have all failed gets no BINV, so its poisoned write is the only
       sign that the entry left the filter. */
    if (l->dir_valid && !l->dir_unknown && !l->dir_lost && !l->binv && !l->active) {
      uint64_t holders = dir_expand(l) | (l->dir_state != DIR_S ? bit(l->dir_owner) : 0);
      if (holders && !live(holders)) {
        l->dir_valid = 0;
        dir_clear_sharers(l);
        silent_victims++;
        note("c%lld victim 0x%llx of failed holders 0x%llx written without BINV", cycle, line,
             (unsigned long long)holders);
      }
    }
    return;
  }
  if (l->mem_write_failed)
    fail(cycle, l->addr, "memory write of 0x%016llx without poison before the failed write was rewritten poisoned",
         (unsigned long long)token);
  l->mem_write_failed = 0;
  int i = hist_index(l, (uint64_t)token);
  if (i < 0) {
    fail(cycle, l->addr, "memory write of 0x%016llx, never stored to this line", (unsigned long long)token);
    return;
  }
  if (i < l->mem_idx)
    fail(cycle, l->addr, "memory write of store %d after store %d was written (out of coherence order)", i, l->mem_idx);
  l->mem_idx = i;
  l->mem_poison = 0;
}

/* DPI: HOME PORTS */
WF_DPI void ref_port_req(long long cycle, int agent, int op, long long line, int txn, int misrouted) {
  if (find_open(agent, txn)) {
    fail(cycle, (uint64_t)line, "agent %d reuses open txn %d", agent, txn);
    return;
  }
  req_t *q = (req_t *)calloc(1, sizeof(req_t));
  q->agent = agent;
  q->op = op;
  q->txn = txn;
  q->line = (uint64_t)line;
  q->misrouted = misrouted || op > OP_PUTX;
  q->ln = q->misrouted ? NULL : find_line(q->line, 1);
  q->arrive = cycle;
  q->snp_htag = -1;
  q->cpl_htag = -1;
  q->exp_cpl = -1;
  q->phase = PH_ARRIVED;
  q->dead = (int)((dead_mask >> agent) & 1); /* sent before the agent failed, no COMP_ACK follows */
  q->must_err = !q->misrouted && ((failed_mask >> agent) & 1);
  q->next = by_agent_txn[agent][txn];
  by_agent_txn[agent][txn] = q;
  if (q->ln) {
    req_t **p = &q->ln->waiting;
    while (*p) p = &(*p)->line_next;
    *p = q;
  }
  if (inj_armed && q->ln) inj_sets[line_set(q->ln->addr)] = 1;
  open_requests++;
  note("c%lld req a%d txn %d %s line 0x%llx%s", cycle, agent, txn, op_names[op & 7], line, q->misrouted ? " (error)" : "");
}

static void binv_check_done(binv_t *b, long cycle) {
  if ((live(b->mask) & ~b->responded) || b->data_beats < b->data_beats_expected) return;
  b->ln->binv = NULL;
  b->ln->binv_done = cycle;
  if (snp_map[b->htag].binv == b) snp_map[b->htag].kind = 0;
  open_binvs--;
  note("c%ld binv done line 0x%llx", cycle, (unsigned long long)b->ln->addr);
  free(b);
}

/* Rebuild the entry from the answers: an owner gives EM, or O with other holders; no owner
   gives S. In the large build a rebuilt entry keeps two sharers exact and goes coarse past two. */
static void query_finish(query_t *y, long cycle) {
  line_t *l = y->ln;
  uint64_t holders = y->holders;
  if (snp_map[y->htag].qry == y) snp_map[y->htag].kind = 0;
  open_queries--;
  if (live(y->mask) & ~y->responded) l->poison_allowed = 1;
  if (dead_mask && y->owner < 0) l->poison_allowed = 1;
  dir_clear_sharers(l);
  if (!holders) {
    l->dir_valid = 0;
  } else {
    if (l->dir_lost || !l->dir_valid) {
      if (lost_ways[line_set(l->addr)] > 0) lost_ways[line_set(l->addr)]--;
    }
    l->dir_valid = 1;
    uint64_t sharers = y->owner >= 0 ? holders & ~bit(y->owner) : holders;
    if (y->owner >= 0) {
      l->dir_state = sharers ? DIR_O : DIR_EM;
      l->dir_owner = y->owner;
    } else {
      l->dir_state = DIR_S;
    }
    if (large_build && popcount64(sharers) > 2) {
      l->dir_coarse = 1;
      for (int a = 0; a < 64; a++)
        if ((sharers >> a) & 1) l->dir_groups |= 1u << (a / 4);
    } else {
      l->dir_exact = sharers;
    }
  }
  l->dir_unknown = 0;
  l->dir_lost = 0;
  l->query_done = 1;
  note("c%ld query done line 0x%llx holders 0x%llx owner %d", cycle, (unsigned long long)l->addr,
       (unsigned long long)holders, y->owner);
  free(y);
}

WF_DPI void ref_port_snp(long long cycle, int op, long long dest, int req_agent, int req_txn, int htag, long long line) {
  uint64_t d = (uint64_t)dest;
  if ((line & 31) != slice_id) fail(cycle, (uint64_t)line, "snoop with slice bits %lld", line & 31);
  if (d == 0 || (d & ~all_agents())) fail(cycle, (uint64_t)line, "snoop destination mask 0x%llx", (unsigned long long)d);
  if (op == SNP_BINV) {
    line_t *l = find_line((uint64_t)line, 1);
    row_count[ROW_BINV]++;
    if (!l->dir_valid)
      fail(cycle, l->addr, "back-invalidation of a line with no filter entry");
    else if (l->dir_unknown)
      fail(cycle, l->addr, "back-invalidation of an UNKNOWN entry");
    else {
      uint64_t exp = dir_expand(l) | ((l->dir_state != DIR_S) ? bit(l->dir_owner) : 0);
      if (live(exp) != live(d))
        fail(cycle, l->addr, "back-invalidation mask 0x%llx, entry holders 0x%llx", (unsigned long long)d,
             (unsigned long long)exp);
    }
    if (l->active)
      fail(cycle, l->addr, "back-invalidation while %s from agent %d holds the line", op_names[l->active->op],
           l->active->agent);
    if (l->binv) {
      fail(cycle, l->addr, "second back-invalidation of the line");
      return;
    }
    if (snp_map[htag].kind) fail(cycle, l->addr, "back-invalidation reuses busy home tag 0x%x", htag);
    l->dir_valid = 0;
    l->dir_unknown = 0;
    l->binv_started = cycle;
    dir_clear_sharers(l);
    binv_t *b = (binv_t *)calloc(1, sizeof(binv_t));
    b->ln = l;
    b->mask = d;
    b->htag = htag;
    b->start = cycle;
    l->binv = b;
    snp_map[htag].kind = 2;
    snp_map[htag].binv = b;
    snp_map[htag].req = NULL;
    open_binvs++;
    note("c%lld binv line 0x%llx mask 0x%llx htag 0x%x", cycle, line, dest, htag);
    /* Sent only to agents that have stopped answering: nothing the model can wait for. */
    binv_check_done(b, (long)cycle);
    return;
  }
  note("c%lld snp op %d dest 0x%llx req a%d txn %d htag 0x%x line 0x%llx", cycle, op, dest, req_agent, req_txn, htag, line);
  if (op == SNP_QUERY) {
    line_t *l = find_line((uint64_t)line, 1);
    int set = line_set(l->addr);
    int broadcast = lost_ways[set] || bcast_sets[set];
    int miss = !l->dir_valid || l->dir_lost;
    int recovery_tracker = (htag >> 2) >= (large_build ? 62 : 31) && (htag >> 2) < (large_build ? 64 : 32);
    /* Injections in repeat mode land in rows the testbench cannot name, so a QUERY is accepted
       anywhere in a set that a request reached while injection was armed, and nowhere else. */
    if (l->dir_unknown)
      query_known++;
    else if (!recovery_tracker && miss && broadcast)
      query_broadcast++;
    else if (recovery_any)
      query_anywhere++;
    else if (inj_sets[set])
      query_inj_set++;
    else if (recovery_tracker)
      fail(cycle, l->addr, "QUERY of recovery tracker %d for a line whose way is not UNKNOWN", htag >> 2);
    else
      fail(cycle, l->addr, "QUERY for a line that neither hits an UNKNOWN way nor misses in a set in broadcast mode");
    if (live(d) != live(all_agents()))
      fail(cycle, l->addr, "QUERY to mask 0x%llx, expected every agent that has not failed 0x%llx",
           (unsigned long long)d, (unsigned long long)live(all_agents()));
    if (snp_map[htag].kind) fail(cycle, l->addr, "QUERY reuses busy home tag 0x%x", htag);
    query_t *y = (query_t *)calloc(1, sizeof(query_t));
    y->ln = l;
    y->mask = d;
    y->owner = -1;
    y->htag = htag;
    snp_map[htag].kind = 3;
    snp_map[htag].qry = y;
    snp_map[htag].req = NULL;
    open_queries++;
    if (live(y->mask) == 0) query_finish(y, cycle);
    return;
  }
  req_t *q = find_open(req_agent, req_txn);
  if (!q) {
    fail(cycle, (uint64_t)line, "snoop op %d names agent %d txn %d, which has no open request", op, req_agent, req_txn);
    return;
  }
  if (q->phase == PH_ARRIVED) start(q, cycle);
  if (q->line != (uint64_t)line)
    fail(cycle, (uint64_t)line, "snoop for request of agent %d txn %d on line 0x%llx", req_agent, req_txn,
         (unsigned long long)q->line);
  if (q->snp_htag < 0) {
    if (snp_map[htag].kind && snp_map[htag].req != q)
      fail(cycle, (uint64_t)line, "snoop reuses busy home tag 0x%x", htag);
    q->snp_htag = htag;
    snp_map[htag].kind = 1;
    snp_map[htag].req = q;
  } else if (q->snp_htag != htag) {
    fail(cycle, (uint64_t)line, "snoops of one request carry home tags 0x%x and 0x%x", q->snp_htag, htag);
  }
  if (op == SNP_FWD_S || op == SNP_FWD_X) {
    if (q->exp_fwd_op != op || d != bit(q->exp_fwd_agent) || q->fwd_seen)
      fail(cycle, q->line, "%s from agent %d (row %s): unexpected %s to mask 0x%llx, expected forward op %d to agent %d",
           op_names[q->op], q->agent, row_names[q->row], op == SNP_FWD_S ? "FWD_S" : "FWD_X", (unsigned long long)d,
           q->exp_fwd_op, q->exp_fwd_agent);
    q->fwd_seen = 1;
  } else if (op == SNP_INV) {
    if ((d & ~q->exp_inv) || (d & q->inv_seen))
      fail(cycle, q->line, "%s from agent %d (row %s): INV to 0x%llx, expected INV mask 0x%llx, already sent 0x%llx",
           op_names[q->op], q->agent, row_names[q->row], (unsigned long long)d, (unsigned long long)q->exp_inv,
           (unsigned long long)q->inv_seen);
    q->inv_seen |= d;
  } else {
    fail(cycle, q->line, "snoop with reserved opcode %d", op);
  }
  q->snooped |= d;
}

WF_DPI void ref_port_rsp_in(long long cycle, int op, int src, int htag) {
  note("c%lld rsp in op %d from a%d htag 0x%x", cycle, op, src, htag);
  if ((dead_mask >> src) & 1) return;
  if (op == RSP_COMP_ACK) {
    req_t *q = cpl_map[htag];
    if ((!q || q->agent != src) && ((failed_mask >> src) & 1)) {
      note("c%lld COMP_ACK of failed agent %d with home tag 0x%x dropped", cycle, src, htag);
      return;
    }
    if (!q || q->agent != src) {
      fail(cycle, 0, "COMP_ACK from agent %d with home tag 0x%x matches no completion", src, htag);
      return;
    }
    release(q, cycle);
    return;
  }
  hmap_t *m = &snp_map[htag];
  if (m->kind == 1) {
    req_t *q = m->req;
    if (!((q->snooped >> src) & 1) || ((q->responded >> src) & 1)) {
      fail(cycle, q->line, "response %d from agent %d not snooped by its request", op, src);
      return;
    }
    q->responded |= bit(src);
    q->last_resp = cycle;
    if (q->fwd_seen && src == q->exp_fwd_agent) {
      if (op == RSP_FWDED)
        q->fwd_result = 1;
      else if (op == RSP_NODATA)
        q->fwd_result = 2;
      else
        fail(cycle, q->line, "forward target answered op %d", op);
    }
  } else if (m->kind == 3) {
    query_t *y = m->qry;
    if (!((y->mask >> src) & 1) || ((y->responded >> src) & 1)) {
      fail(cycle, y->ln->addr, "QUERY answer from agent %d not queried", src);
      return;
    }
    if (op < RSP_QRY_I || op > RSP_QRY_M) fail(cycle, y->ln->addr, "QUERY answered with op %d", op);
    y->responded |= bit(src);
    if (op >= RSP_QRY_S && op <= RSP_QRY_M) y->holders |= bit(src);
    if (op >= RSP_QRY_E && op <= RSP_QRY_M && y->owner < 0) {
      y->owner = src;
      y->owner_dirty = op != RSP_QRY_E;
    }
    if ((live(y->mask) & ~y->responded) == 0) query_finish(y, cycle);
  } else if (m->kind == 2) {
    binv_t *b = m->binv;
    if (!((b->mask >> src) & 1) || ((b->responded >> src) & 1)) {
      fail(cycle, b->ln->addr, "back-invalidation response from agent %d not snooped", src);
      return;
    }
    b->responded |= bit(src);
    if (op == RSP_BINV_DATA) b->data_beats_expected += 2;
    binv_check_done(b, cycle);
  } else {
    fail(cycle, 0, "response %d from agent %d with home tag 0x%x matches no snoop", op, src, htag);
  }
}

/* Error completion of a read from a failed agent: no lookup, the entry and the line's order stay
   as they were. */
static void fail_error_start(req_t *q, long cycle) {
  q->phase = PH_STARTED;
  q->start = cycle;
  q->fail_err = 1;
  unlink_waiting(q);
  expect(q, ROW_ERR_FAILED, -1, 0, 0, q->op == OP_PUTX ? CPL_WB_ERR : CPL_ERR_DAT, GR_I);
  fail_reads_err++;
  if (q->must_err) fail_reads_required++;
  note("c%ld error completion a%d txn %d %s line 0x%llx from a failed agent", cycle, q->agent, q->txn,
       op_names[q->op], (unsigned long long)q->line);
}

static void check_complete(req_t *q, long cycle, int kind, int grant, int htag) {
  if (q->phase == PH_ARRIVED) start(q, cycle);
  int exp = q->exp_cpl;
  int ok = 0;
  /* A forward target that answered before it stopped was not timed out, so memory data stays good. */
  int fwd_dead = q->exp_fwd_op >= 0 && ((dead_mask >> q->exp_fwd_agent) & 1) && q->fwd_result == 0;
  if (fwd_dead) q->expect_poison = 1;
  switch (exp) {
    case CPL_DAT: ok = kind == RSPO_DAT && grant == q->exp_grant; break;
    case CPL_FWD:
      if (fwd_dead)
        ok = kind == RSPO_DAT && grant == q->exp_grant;
      else if (q->fwd_result == 1)
        ok = kind == RSPO_COMP && grant == q->exp_grant;
      else if (q->fwd_result == 2)
        ok = kind == RSPO_DAT && grant == q->exp_grant;
      break;
    case CPL_COMP_UPG: ok = kind == RSPO_COMP_UPG && grant == GR_M; break;
    case CPL_WB_GO: ok = kind == RSPO_WB_GO; break;
    case CPL_WB_STALE: ok = kind == RSPO_WB_STALE; break;
    case CPL_ERR_DAT: ok = kind == RSPO_DAT && grant == GR_I; break;
    case CPL_WB_ERR: ok = kind == RSPO_WB_ERR; break;
    default: break;
  }
  if (!ok)
    fail(cycle, q->line, "%s from agent %d txn %d (row %s): completion %s grant %s, expected %s grant %s (forward answer %d)",
         op_names[q->op], q->agent, q->txn, row_names[q->row], rspo_names[kind], gr_names[grant & 3], cpl_names[exp],
         gr_names[q->exp_grant], q->fwd_result);
  if (q->exp_fwd_op >= 0 && !q->fwd_seen && !fwd_dead)
    fail(cycle, q->line, "%s from agent %d (row %s) completed without its forward to agent %d", op_names[q->op],
         q->agent, row_names[q->row], q->exp_fwd_agent);
  if (live(q->inv_seen) != live(q->exp_inv))
    fail(cycle, q->line, "%s from agent %d (row %s) completed with INV sent to 0x%llx, expected 0x%llx", op_names[q->op],
         q->agent, row_names[q->row], (unsigned long long)q->inv_seen, (unsigned long long)q->exp_inv);
  if ((live(q->snooped) & ~q->responded) || (live(q->snooped) && q->last_resp >= cycle))
    fail(cycle, q->line, "%s from agent %d (row %s) completed before every snoop response was in (snooped 0x%llx, answered 0x%llx)",
         op_names[q->op], q->agent, row_names[q->row], (unsigned long long)q->snooped, (unsigned long long)q->responded);
  q->phase = PH_COMPLETED;
  q->complete = cycle;
  q->cpl_htag = htag;
  if (q->snp_htag >= 0 && snp_map[q->snp_htag].req == q) snp_map[q->snp_htag].kind = 0;
  note("c%ld complete a%d txn %d %s kind %s grant %s htag 0x%x", cycle, q->agent, q->txn, op_names[q->op],
       rspo_names[kind], gr_names[grant & 3], htag);
}

WF_DPI void ref_port_rsp_out(long long cycle, int op, int dest, int txn, int htag, int grant) {
  req_t *q = find_open(dest, txn);
  if (!q) {
    fail(cycle, 0, "RSP out op %d to agent %d txn %d, which has no open request", op, dest, txn);
    return;
  }
  /* A PUTX admitted after its agent failed is refused without a lookup. One admitted before is
     looked up, and gets WB_ERR in place of WB_GO once its agent has failed, with the line then
     written poisoned. Both are logged as REQ errors. */
  if (op == RSPO_WB_ERR && !q->misrouted) {
    if (q->must_err && q->phase == PH_ARRIVED) {
      fail_error_start(q, cycle);
    } else if (q->dead || agent_failed(q->agent)) {
      if (q->phase == PH_ARRIVED) start(q, cycle);
      if (q->exp_cpl == CPL_WB_GO) {
        q->exp_cpl = CPL_WB_ERR;
        if (q->ln) q->ln->poison_allowed = 1;
        fail_reads_err++;
      }
    } else {
      fail(cycle, q->line, "WB_ERR for a PUTX with good address from agent %d, which has not failed", dest);
    }
  }
  check_complete(q, cycle, op, grant, htag);
  /* No wait starts on an agent that has failed. */
  if (q->dead || (op != RSPO_WB_GO && agent_failed(q->agent))) {
    release(q, cycle);
  } else if (op == RSPO_COMP || op == RSPO_COMP_UPG || op == RSPO_WB_GO) {
    if (cpl_map[htag]) fail(cycle, q->line, "completion reuses home tag 0x%x still waiting for its acknowledgement", htag);
    cpl_map[htag] = q;
    q->beats = 2;
  } else {
    release(q, cycle);
  }
}

WF_DPI void ref_port_dat_out(long long cycle, int dest, int txn, int htag, int beat, int grant, int poison, int error,
                             long long token) {
  req_t *q = find_completing(dest, txn);
  if (!q) {
    q = find_open(dest, txn);
    if (!q) {
      fail(cycle, 0, "DAT out to agent %d txn %d, which has no open request", dest, txn);
      return;
    }
    if (error && !q->misrouted) {
      if (fail_read(q) && q->phase == PH_ARRIVED)
        fail_error_start(q, cycle);
      else if (fail_read(q))
        fail(cycle, q->line, "DAT out with error for a read from a failed agent that was already served");
      else
        fail(cycle, q->line, "DAT out with error for a request with good address and opcode from agent %d, "
             "which has not stopped answering", dest);
    }
    check_complete(q, cycle, RSPO_DAT, grant, htag);
    q->beats = 0;
    if (beat != 0) fail(cycle, q->line, "DAT out beat %d sent first", beat);
    q->dat_poison = poison;
    q->dat_grant = grant;
    q->dat_token = (uint64_t)token;
    if (q->misrouted || q->fail_err) {
      if (!error || !poison) fail(cycle, q->line, "error completion without error and poison (error %d poison %d)", error, poison);
    } else if (q->ln) {
      line_t *l = q->ln;
      if (!l->last_read_valid) {
        fail(cycle, l->addr, "DAT out to agent %d with no memory read of the line", dest);
      } else {
        if (!poison && l->last_read_poison)
          fail(cycle, l->addr, "DAT out without poison, memory read returned poison");
        else if (poison && !l->last_read_poison && !l->poison_allowed && !q->expect_poison)
          fail(cycle, l->addr, "DAT out poisoned, memory read returned good data");
        if (q->expect_poison && !poison)
          fail(cycle, l->addr, "DAT out to agent %d without poison after its forward owner failed", dest);
        if (!poison && !l->last_read_poison && (uint64_t)token != l->last_read_token)
          fail(cycle, l->addr, "DAT out data 0x%016llx, memory returned 0x%016llx", (unsigned long long)token,
               (unsigned long long)l->last_read_token);
      }
      if (!poison && (uint64_t)token != latest(l))
        fail(cycle, l->addr, "memory data 0x%016llx to agent %d is not the last store 0x%016llx", (unsigned long long)token,
             dest, (unsigned long long)latest(l));
    }
  } else {
    if (q->cpl_htag != htag || q->dat_grant != grant || q->dat_poison != poison)
      fail(cycle, q->line, "DAT out beats of one completion differ in home tag, grant or poison");
  }
  q->beats++;
  if (q->beats == 2) {
    if (q->ln && !q->fail_err) q->ln->last_read_valid = 0;
    if (grant == GR_I || error || q->dead || agent_failed(q->agent)) {
      release(q, cycle);
    } else {
      if (cpl_map[htag]) fail(cycle, q->line, "completion reuses home tag 0x%x still waiting for its acknowledgement", htag);
      cpl_map[htag] = q;
    }
  }
}

WF_DPI void ref_port_dat_in(long long cycle, int src, int htag, int beat, int poison, int data_valid, long long token) {
  note("c%lld dat in from a%d htag 0x%x beat %d poison %d valid %d", cycle, src, htag, beat, poison, data_valid);
  if ((dead_mask >> src) & 1) return;
  if (!dat_in_seen[htag]) {
    dat_in_src[htag] = src;
    dat_in_poison[htag] = poison;
    dat_in_valid[htag] = data_valid;
    dat_in_token[htag] = 0;
  } else if (dat_in_src[htag] != src) {
    fail(cycle, 0, "DAT in beats with home tag 0x%x from agents %d and %d", htag, dat_in_src[htag], src);
  }
  if (beat == 0) dat_in_token[htag] = (uint64_t)token;
  dat_in_seen[htag] |= 1 << beat;
  if (dat_in_seen[htag] != 3) return;
  dat_in_seen[htag] = 0;
  line_t *l = NULL;
  req_t *q = cpl_map[htag];
  binv_t *b = snp_map[htag].kind == 2 ? snp_map[htag].binv : NULL;
  if (q && q->exp_cpl == CPL_WB_GO && q->agent == src) {
    l = q->ln;
    /* A beat of the last cycles before the bound may already meet the expiry. */
    if (wait_bound && cycle - q->complete >= wait_bound - 4) l->wb_late = 1;
  } else if (b && ((b->mask >> src) & 1)) {
    l = b->ln;
  } else if ((failed_mask >> src) & 1) {
    note("c%lld DAT in of failed agent %d with home tag 0x%x dropped", cycle, src, htag);
    return;
  } else {
    fail(cycle, 0, "DAT in from agent %d with home tag 0x%x matches no WB_GO or BINV_DATA", src, htag);
    return;
  }
  if (dat_in_poison[htag]) l->poison_allowed = 1;
  if (dat_in_valid[htag] && !dat_in_poison[htag] && dat_in_token[htag] != latest(l))
    fail(cycle, l->addr, "write-back data 0x%016llx from agent %d is not the last store 0x%016llx",
         (unsigned long long)dat_in_token[htag], src, (unsigned long long)latest(l));
  if (q && l == q->ln) {
    release(q, cycle);
  } else {
    b->data_beats += 2;
    binv_check_done(b, cycle);
  }
}

/* DPI: END OF TEST */
WF_DPI void ref_final_check(long long cycle, int quiet) {
  if (quiet && open_requests) fail(cycle, 0, "%ld requests still open at the end of the test", open_requests);
  if (quiet && open_binvs) fail(cycle, 0, "%ld back-invalidations still open at the end of the test", open_binvs);
  if (quiet && open_queries) fail(cycle, 0, "%ld QUERY broadcasts still open at the end of the test", open_queries);
  int *per_set = (int *)calloc((size_t)sf_sets, sizeof(int));
  for (size_t i = 0; i < table_size; i++)
    for (line_t *l = table[i]; l; l = l->next) {
      if (l->dir_valid) per_set[(l->addr >> 5) & (uint64_t)(sf_sets - 1)]++;
      uint64_t covered = 0;
      if (l->dir_unknown || l->dir_lost) covered = ~0ULL;
      else if (l->dir_valid) covered = dir_expand(l) | (l->dir_state != DIR_S ? bit(l->dir_owner) : 0);
      for (int a = 0; a < num_agents; a++)
        if (l->st[a] != ST_I && !((covered >> a) & 1))
          fail(cycle, l->addr, "agent %d holds the line in %s, not covered by the filter entry", a, st_names[l->st[a]]);
      check_swmr(l, cycle);
    }
  for (int s = 0; s < sf_sets; s++)
    if (per_set[s] > sf_ways) fail(cycle, 0, "set %d holds %d lines, more than %d ways", s, per_set[s], sf_ways);
  free(per_set);
}

/* DPI: FAILED AGENTS AND FILTER ERRORS */
WF_DPI void ref_agent_dead(long long cycle, int agent) {
  dead_mask |= bit(agent);
  note("c%lld agent %d failed", cycle, agent);
  for (size_t i = 0; i < table_size; i++)
    for (line_t *l = table[i]; l; l = l->next) {
      int dirty = l->st[agent] == ST_M || l->st[agent] == ST_O || l->st[agent] == ST_E;
      if (dirty) l->poison_allowed = 1;
      dir_owner_failed(l);
      l->st[agent] = ST_I;
      l->poi[agent] = 0;
    }
  for (int t = 0; t < MAX_TXN; t++) {
    req_t *r = by_agent_txn[agent][t];
    while (r) {
      req_t *n = r->next;
      r->dead = 1;
      if (r->phase == PH_COMPLETED) release(r, (long)cycle);
      r = n;
    }
  }
  /* binvs and queries waiting only on this agent finish now */
  for (int h = 0; h < MAX_HTAG; h++) {
    if (snp_map[h].kind == 2) binv_check_done(snp_map[h].binv, (long)cycle);
    else if (snp_map[h].kind == 3 && (live(snp_map[h].qry->mask) & ~snp_map[h].qry->responded) == 0)
      query_finish(snp_map[h].qry, (long)cycle);
  }
}

/* The testbench has seen the agent in FAILED: its reads that reach the home from now on are
   admitted after the failure and get the error completion. */
WF_DPI void ref_agent_failed(int agent) { failed_mask |= bit(agent); }

/* The testbench has seen the waits of the agent expire: each is released, and a line whose
   writeback data never came may be written poisoned. */
WF_DPI void ref_waits_expired(long long cycle, int agent) {
  for (int t = 0; t < MAX_TXN; t++) {
    req_t *r = by_agent_txn[agent][t];
    while (r) {
      req_t *n = r->next;
      if (r->phase == PH_COMPLETED) {
        if (r->exp_cpl == CPL_WB_GO && r->ln) r->ln->poison_allowed = 1;
        release(r, (long)cycle);
      }
      r = n;
    }
  }
}

WF_DPI void ref_wait_bound(int cycles) { wait_bound = cycles; }

/* 0: error completions, 1: of those, reads that arrived after FAILED showed the agent, 2: served normally */
WF_DPI int ref_fail_reads(int kind) {
  return (int)(kind == 0 ? fail_reads_err : kind == 1 ? fail_reads_required : fail_reads_served);
}

WF_DPI void ref_print_fail_reads(void) {
  if (dead_mask)
    printf("reads from agents that stopped answering: %ld error completions (%ld arrived after FAILED showed the "
           "agent), %ld served normally; %ld victims of failed holders written without BINV\n",
           fail_reads_err, fail_reads_required, fail_reads_served, silent_victims);
}

WF_DPI void ref_sf_unknown(long long line) {
  line_t *l = find_line((uint64_t)line, 1);
  damage_injected = 1;
  if (l->dir_valid) l->dir_unknown = 1;
}

WF_DPI void ref_damage_injected(void) { damage_injected = 1; }

/* Injection armed or disarmed. The next row write may belong to any request already open. */
WF_DPI void ref_inj_armed(int on) {
  inj_armed = on;
  if (!on) return;
  damage_injected = 1;
  for (int a = 0; a < MAX_AGENTS; a++)
    for (int t = 0; t < MAX_TXN; t++)
      for (req_t *r = by_agent_txn[a][t]; r; r = r->next)
        if (r->ln) inj_sets[line_set(r->ln->addr)] = 1;
}

WF_DPI void ref_recovery_any(int on) {
  recovery_any = on;
  if (on) damage_injected = 1;
}

/* DPI: DEBUG WINDOW */
typedef struct {
  int valid, lost, state, owner, uncorr;
  uint64_t tag;
  uint32_t sharers;
} dbg_way_t;

static dbg_way_t dbg_ways[16];
static int *dbg_sets = NULL;
static int dbg_nsets = 0;
static int dbg_count = -1; /* lost-line count of the set being checked, -1 when not read */
static int dbg_final = 0;  /* 1: every uncorrectable error has had its scrub pass, 2: and every line was requested */

WF_DPI void ref_dbg_count(int count) { dbg_count = count; }

WF_DPI void ref_dbg_final(int on) { dbg_final = on; }

/* Sets that hold a predicted entry, an agent copy or a LOST way, in ascending order. */
WF_DPI int ref_dbg_begin(void) {
  char *mark = (char *)calloc((size_t)sf_sets, 1);
  for (size_t i = 0; i < table_size; i++)
    for (line_t *l = table[i]; l; l = l->next) {
      int held = l->dir_valid || l->dir_lost;
      for (int a = 0; a < num_agents && !held; a++) held = l->st[a] != ST_I;
      if (held) mark[line_set(l->addr)] = 1;
    }
  for (int s = 0; s < sf_sets; s++)
    if (lost_ways[s]) mark[s] = 1;
  free(dbg_sets);
  dbg_sets = (int *)malloc(sizeof(int) * (size_t)sf_sets);
  dbg_nsets = 0;
  for (int s = 0; s < sf_sets; s++)
    if (mark[s]) dbg_sets[dbg_nsets++] = s;
  free(mark);
  return dbg_nsets;
}

WF_DPI int ref_dbg_set(int i) { return i >= 0 && i < dbg_nsets ? dbg_sets[i] : 0; }

WF_DPI void ref_dbg_way(int way, int valid, int lost, long long tag, int state, int owner, int sharers, int uncorr) {
  if (way < 0 || way >= 16) return;
  dbg_ways[way].valid = valid;
  dbg_ways[way].lost = lost;
  dbg_ways[way].tag = (uint64_t)tag;
  dbg_ways[way].state = state;
  dbg_ways[way].owner = owner;
  dbg_ways[way].sharers = (uint32_t)sharers;
  dbg_ways[way].uncorr = uncorr;
}

/* Agents in the sharer field as stored, without the owner. */
static uint64_t dbg_sharers(dbg_way_t *w) {
  uint64_t m = 0;
  if (!large_build) return (uint64_t)w->sharers & all_agents();
  if ((w->sharers >> 28) & 1) {
    for (int g = 0; g < 16; g++)
      if ((w->sharers >> g) & 1) m |= 0xFULL << (4 * g);
    return m & all_agents();
  }
  for (int k = 0; k < 4; k++)
    if ((w->sharers >> (7 * k + 6)) & 1) m |= bit((w->sharers >> (7 * k)) & 0x3F);
  return m;
}

static uint64_t dbg_holders(dbg_way_t *w) {
  uint64_t m = dbg_sharers(w);
  if (w->state == DIR_EM || w->state == DIR_O) m |= bit(w->owner);
  return m;
}

/* Compare the entries read from one set with the prediction. With sync set, the damage that
   the read found (UNKNOWN and LOST ways) is taken into the prediction first, because the
   testbench cannot tell which way an injection hit. Returns the number of mismatches. */
WF_DPI int ref_dbg_check_set(long long cycle, int set, int sync) {
  long before = errors;
  int lost = 0;
  int count = dbg_count;
  dbg_count = -1;
  for (int w = 0; w < sf_ways; w++) {
    dbg_way_t *d = &dbg_ways[w];
    if (d->valid && d->lost) lost++;
    if (d->uncorr && !damage_injected) fail(cycle, 0, "debug read of set %d way %d found an uncorrectable error", set, w);
    if (d->valid && !d->lost && d->state == 3 && !damage_injected)
      fail(cycle, 0, "set %d way %d is UNKNOWN with no error injected", set, w);
    if (d->valid && !d->lost && d->state == 3 && dbg_final)
      fail(cycle, 0, "set %d way %d is still UNKNOWN after a scrub pass over every set", set, w);
    if (count >= 0 && d->lost && !d->valid) fail(cycle, 0, "set %d way %d is LOST but not valid", set, w);
  }
  if (count > 0 && !damage_injected) fail(cycle, 0, "set %d has lost-line count %d with no error injected", set, count);
  /* broadcast mode: a LOST way or a non-zero lost-line count */
  int broadcast = lost || count > 0;
  if (broadcast)
    bcast_sets[set] = 1;
  else if (count == 0)
    bcast_sets[set] = 0;
  int held_outside = 0;
  if (sync) lost_ways[set] = lost;
  if (lost && !damage_injected) fail(cycle, 0, "set %d has %d LOST ways with no error injected", set, lost);
  for (size_t i = 0; i < table_size; i++)
    for (line_t *l = table[i]; l; l = l->next) {
      if (line_set(l->addr) != set) continue;
      int hit = -1, hits = 0;
      for (int w = 0; w < sf_ways; w++)
        if (dbg_ways[w].valid && !dbg_ways[w].lost && dbg_ways[w].tag == line_tag(l->addr)) {
          if (hit < 0) hit = w;
          hits++;
        }
      if (hits > 1) fail(cycle, l->addr, "set %d holds the line's tag in %d ways", set, hits);
      int unknown = hit >= 0 && dbg_ways[hit].state == 3;
      if (sync) {
        if (unknown && l->dir_valid) l->dir_unknown = 1;
        if (hit < 0 && l->dir_valid && broadcast) {
          l->dir_valid = 0;
          l->dir_lost = 1;
          dir_clear_sharers(l);
        }
      }
      if (l->binv) continue;
      if (l->dir_valid && !l->dir_unknown) {
        if (hit < 0) {
          if (!broadcast) fail(cycle, l->addr, "predicted entry (state %d owner %d) is missing from set %d", l->dir_state, l->dir_owner, set);
        } else if (unknown) {
          if (!recovery_any) fail(cycle, l->addr, "entry is UNKNOWN, predicted state %d", l->dir_state);
        } else {
          dbg_way_t *d = &dbg_ways[hit];
          uint64_t exp_sh = dir_expand(l);
          uint64_t got_sh = dbg_sharers(d);
          int coarse = large_build && ((d->sharers >> 28) & 1);
          if (d->state != l->dir_state || (l->dir_state != DIR_S && d->owner != l->dir_owner) ||
              coarse != l->dir_coarse || got_sh != exp_sh)
            fail(cycle, l->addr, "set %d way %d holds state %d owner %d sharers 0x%08x, predicted state %d owner %d sharers 0x%llx%s",
                 set, hit, d->state, d->owner, d->sharers, l->dir_state, l->dir_owner, (unsigned long long)exp_sh,
                 l->dir_coarse ? " coarse" : "");
        }
      } else if (!l->dir_valid && !l->dir_lost && hit >= 0 && !(recovery_any && unknown)) {
        fail(cycle, l->addr, "set %d way %d holds an entry (state %d owner %d) for a line the model has none", set, hit,
             dbg_ways[hit].state, dbg_ways[hit].owner);
      }
      uint64_t covered = broadcast ? ~0ULL : 0;
      if (hit >= 0) covered |= unknown ? ~0ULL : dbg_holders(&dbg_ways[hit]);
      int held = 0;
      for (int a = 0; a < num_agents; a++) {
        if (l->st[a] == ST_I || ((dead_mask >> a) & 1)) continue;
        held = 1;
        if (!((covered >> a) & 1))
          fail(cycle, l->addr, "agent %d holds the line in %s, not covered by set %d", a, st_names[l->st[a]], set);
      }
      if (held && hit < 0) held_outside++;
      if (held && hit < 0 && dbg_final == 2)
        fail(cycle, l->addr, "held line has no entry in set %d after a request to every line recovered it", set);
    }
  /* Every held line outside the entries is one LOST way or one unit of the count, unless the
     count saturated. */
  if (count >= 0 && count < 15 && held_outside > lost + count)
    fail(cycle, 0, "set %d: %d held lines have no entry, but it has %d LOST ways and lost-line count %d", set,
         held_outside, lost, count);
  return (int)(errors - before);
}

WF_DPI int ref_line_unknown(long long line) {
  line_t *l = find_line((uint64_t)line, 0);
  return l && (l->dir_unknown || l->dir_lost);
}

WF_DPI int ref_lost_count(long long line) { return lost_ways[line_set((uint64_t)line)]; }
