/* =============================================================================
 * hwd_ref.c : transaction-level reference model for the top tests
 * =============================================================================
 */

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* ===========================================================================
 * Limits and codes
 * ===========================================================================
 */

#define LINE_BYTES   64
#define NUM_CQID     512
#define NUM_UQID     4096
#define HASH_SIZE    65536
#define TIME_OPEN    INT64_MAX
#define MAX_REPORTS  20

/* D2H request opcodes, as in the package */
enum { OP_RD_CURR = 1, OP_RD_SHARED, OP_RD_OWN, OP_RD_OWN_NO_DATA,
       OP_CLEAN_EVICT, OP_DIRTY_EVICT };

/* D2H response opcodes */
enum { RSP_I_HIT_I = 0, RSP_V_HIT_V, RSP_I_HIT_SE, RSP_S_HIT_SE,
       RSP_S_FWD_M, RSP_I_FWD_M, RSP_V_FWD_V };

/* snoop opcodes */
enum { SNP_DATA = 0, SNP_INV, SNP_CUR };

/* MESI and permission levels */
enum { PERM_I = 0, PERM_S = 1, PERM_EM = 2 };
enum { MESI_I = 0, MESI_S, MESI_E, MESI_M };

/* whether an owned copy holds data that memory lacks */
enum { DIRTY_NO = 0, DIRTY_YES, DIRTY_MAYBE };

/* outstanding AXI reads of a line, by the request a miss sends */
enum { RD_CURR = 0, RD_SHARED, RD_OWN, RD_KINDS };

/* line states returned to the tests */
enum { STATE_I = 0, STATE_S, STATE_E, STATE_M, STATE_EM };

/* ===========================================================================
 * Per-line state
 * ===========================================================================
 */

typedef struct {
  int64_t  start;
  int64_t  end;
  int      handle;
  int      maybe;
  uint64_t be;
  uint8_t  data[LINE_BYTES];
} write_rec_t;

typedef struct {
  int64_t start;
  int64_t end;
} own_span_t;

typedef struct line_s {
  int64_t        addr;
  int            used;
  write_rec_t   *writes;
  int            write_count;
  int            write_cap;
  own_span_t    *spans;
  int            span_count;
  int            span_cap;
  int            perm;
  int            evict_live;
  int            evict_pulled;
  int            evict_taken;
  int            taken_early;
  int            taken_dirty;
  int64_t        evict_start;
  int            evict_op;
  int            dirty;
  int            reads[RD_KINDS];
} line_t;

typedef struct {
  int      live;
  int      op;
  int64_t  line;
  int64_t  start;
  int      go_seen;
} req_t;

typedef struct {
  int      live;
  int      op;
  int64_t  line;
  int64_t  start;
  int      rsp_seen;
  int      want_data;
  int      data_seen;
} snoop_t;

static line_t  lines[HASH_SIZE];
static req_t   reqs[NUM_CQID];
static snoop_t snoops[NUM_UQID];
static int     error_count;
static int     next_handle = 1;

/* ===========================================================================
 * Helpers
 * ===========================================================================
 */

static void report(const char *fmt, int64_t a, int64_t b, int64_t c) {
  error_count++;
  if (error_count <= MAX_REPORTS) {
    printf("REF ERROR: ");
    printf(fmt, (long long)a, (long long)b, (long long)c);
    printf("\n");
    fflush(stdout);
  }
}

static uint8_t init_byte(int64_t line, int byte) {
  uint64_t x = (uint64_t)line * 0x9E3779B97F4A7C15ull + (uint64_t)byte * 0xBF58476D1CE4E5B9ull;
  x ^= x >> 29;
  x *= 0x94D049BB133111EBull;
  x ^= x >> 32;
  return (uint8_t)x;
}

static line_t *find_line(int64_t addr) {
  uint64_t h = ((uint64_t)addr * 0x9E3779B97F4A7C15ull) >> 48;
  for (int i = 0; i < HASH_SIZE; i++) {
    line_t *l = &lines[(h + i) % HASH_SIZE];
    if (l->used && l->addr == addr) return l;
    if (!l->used) {
      l->used = 1;
      l->addr = addr;
      l->perm = PERM_I;
      return l;
    }
  }
  fprintf(stderr, "REF FATAL: line table full\n");
  exit(2);
}

static write_rec_t *add_write(line_t *l) {
  if (l->write_count == l->write_cap) {
    l->write_cap = l->write_cap ? 2 * l->write_cap : 16;
    l->writes = (write_rec_t *)realloc(l->writes, sizeof(write_rec_t) * l->write_cap);
  }
  write_rec_t *w = &l->writes[l->write_count++];
  memset(w, 0, sizeof(*w));
  return w;
}

static void span_open(line_t *l, int64_t t) {
  if (l->span_count && l->spans[l->span_count - 1].end == TIME_OPEN) return;
  if (l->span_count == l->span_cap) {
    l->span_cap = l->span_cap ? 2 * l->span_cap : 8;
    l->spans = (own_span_t *)realloc(l->spans, sizeof(own_span_t) * l->span_cap);
  }
  l->spans[l->span_count].start = t;
  l->spans[l->span_count].end = TIME_OPEN;
  l->span_count++;
}

static void span_close(line_t *l, int64_t t) {
  if (l->span_count && l->spans[l->span_count - 1].end == TIME_OPEN)
    l->spans[l->span_count - 1].end = t;
}

static void lose_to(line_t *l, int perm, int64_t t) {
  if (l->perm == PERM_EM && perm != PERM_EM) span_close(l, t);
  l->perm = perm;
}

static int open_writes(line_t *l) {
  int n = 0;
  for (int i = 0; i < l->write_count; i++) {
    write_rec_t *w = &l->writes[i];
    if (w->handle != 0 && w->end == TIME_OPEN && !w->maybe) n++;
  }
  return n;
}

/* a victim entry that has not been pulled and still holds the line */
static int entry_holds(line_t *l) {
  return l->evict_live && !l->evict_pulled && !l->evict_taken;
}

static uint8_t get_byte(const svBitVecVal *v, int byte) {
  return (uint8_t)(v[byte >> 2] >> (8 * (byte & 3)));
}

/* ===========================================================================
 * Memory values
 * ===========================================================================
 */

void ref_reset(void) {
  for (int i = 0; i < HASH_SIZE; i++) {
    free(lines[i].writes);
    free(lines[i].spans);
  }
  memset(lines, 0, sizeof(lines));
  memset(reqs, 0, sizeof(reqs));
  memset(snoops, 0, sizeof(snoops));
}

int ref_error_count(void) { return error_count; }

void ref_init_line(long long line, svBitVecVal *data) {
  for (int i = 0; i < LINE_BYTES / 4; i++) data[i] = 0;
  for (int b = 0; b < LINE_BYTES; b++)
    data[b >> 2] |= (svBitVecVal)init_byte(line, b) << (8 * (b & 3));
}

int ref_wr_open(void) { return next_handle++; }

void ref_wr_bytes(int handle, long long line, long long mask, const svBitVecVal *data,
                  long long t) {
  line_t *l = find_line(line);
  write_rec_t *w = NULL;
  for (int i = l->write_count - 1; i >= 0; i--)
    if (l->writes[i].handle == handle) { w = &l->writes[i]; break; }
  if (!w) {
    w = add_write(l);
    w->handle = handle;
    w->start = t;
    w->end = TIME_OPEN;
    if (l->perm == PERM_EM && l->dirty == DIRTY_NO) l->dirty = DIRTY_MAYBE;
  }
  for (int b = 0; b < LINE_BYTES; b++)
    if ((mask >> b) & 1) {
      w->be |= 1ull << b;
      w->data[b] = get_byte(data, b);
    }
}

/* A write that ended with an error may or may not have landed, so it stays
 * a candidate value but never hides an older one. */
void ref_wr_close(int handle, long long t, int ok) {
  for (int i = 0; i < HASH_SIZE; i++) {
    line_t *l = &lines[i];
    if (!l->used) continue;
    for (int k = l->write_count - 1; k >= 0; k--) {
      write_rec_t *w = &l->writes[k];
      if (w->handle != handle) continue;
      if (ok) {
        w->end = t;
        int owned = 0;
        for (int s = 0; s < l->span_count; s++)
          if (l->spans[s].start <= t && l->spans[s].end >= w->start) owned = 1;
        if (!owned)
          report("line 0x%llx written (AW at %lld, B at %lld) while the device held no E/M",
                 l->addr, w->start, t);
        /* The commit lies between AW and B, so it fell in the open span when no
         * other span overlapped that interval. */
        if (l->perm == PERM_EM && l->span_count > 0) {
          int in_span = l->spans[l->span_count - 1].start <= w->start || l->span_count == 1 ||
                        l->spans[l->span_count - 2].end < w->start;
          if (in_span) {
            if (l->evict_live && l->evict_op == OP_CLEAN_EVICT)
              report("line 0x%llx left by CleanEvict although a write (AW at %lld) committed on it",
                     l->addr, w->start, 0);
            l->dirty = DIRTY_YES;
          }
        }
      } else {
        w->maybe = 1;
      }
      break;
    }
  }
}

void ref_host_write(long long line, long long mask, const svBitVecVal *data, long long t) {
  line_t *l = find_line(line);
  if (l->perm != PERM_I)
    report("host write to line 0x%llx at %lld while the device may hold it (perm %lld)",
           line, t, l->perm);
  write_rec_t *w = add_write(l);
  w->handle = 0;
  w->start = t;
  w->end = t;
  for (int b = 0; b < LINE_BYTES; b++)
    if ((mask >> b) & 1) {
      w->be |= 1ull << b;
      w->data[b] = get_byte(data, b);
    }
}

/* A byte value is legal when some write of it could be the latest one seen at
 * a point of [start, end]: it began by end, and no write that surely came
 * after it was surely done before start. */
static int byte_legal(line_t *l, int byte, uint8_t value, int64_t start, int64_t end) {
  int64_t after = INT64_MIN;
  for (int i = 0; i < l->write_count; i++) {
    write_rec_t *w = &l->writes[i];
    if (!((w->be >> byte) & 1) || w->maybe || w->end == TIME_OPEN) continue;
    if (w->end < start && w->start > after) after = w->start;
  }
  if (after == INT64_MIN && init_byte(l->addr, byte) == value) return 1;
  for (int i = 0; i < l->write_count; i++) {
    write_rec_t *w = &l->writes[i];
    if (!((w->be >> byte) & 1) || w->start > end) continue;
    if (w->end != TIME_OPEN && w->end < after) continue;
    if (w->data[byte] == value) return 1;
  }
  return 0;
}

int ref_check(long long line, long long mask, const svBitVecVal *data, long long start,
              long long end) {
  line_t *l = find_line(line);
  int bad = 0;
  for (int b = 0; b < LINE_BYTES; b++) {
    if (!((mask >> b) & 1)) continue;
    if (!byte_legal(l, b, get_byte(data, b), start, end)) {
      if (!bad)
        report("line 0x%llx byte %lld holds an illegal value (window ends %lld)",
               line, b, end);
      bad++;
    }
  }
  return bad;
}

/* ===========================================================================
 * Device permission
 * ===========================================================================
 */

void ref_d2h_req(int cqid, int op, long long line, long long t) {
  line_t *l = find_line(line);
  if (cqid < 0 || cqid >= NUM_CQID) return;
  if (reqs[cqid].live)
    report("CQID %lld reused at %lld before its request completed (line 0x%llx)",
           cqid, t, line);
  reqs[cqid].live = 1;
  reqs[cqid].op = op;
  reqs[cqid].line = line;
  reqs[cqid].start = t;
  reqs[cqid].go_seen = 0;
  if (op == OP_CLEAN_EVICT || op == OP_DIRTY_EVICT) {
    /* A snoop can take a victim entry before its request leaves the block. */
    if (l->perm != PERM_EM && !l->taken_early)
      report("eviction of line 0x%llx at %lld without E/M (perm %lld)", line, t, l->perm);
    if (l->evict_live)
      report("second eviction of line 0x%llx at %lld", line, t, 0);
    if (l->perm == PERM_EM) {
      if (op == OP_CLEAN_EVICT && l->dirty == DIRTY_YES)
        report("CleanEvict of line 0x%llx at %lld, which the device holds in M", line, t, 0);
      if (op == OP_DIRTY_EVICT && l->dirty == DIRTY_NO)
        report("DirtyEvict of line 0x%llx at %lld, which the device holds in E", line, t, 0);
    } else if (l->taken_early) {
      if (op != (l->taken_dirty ? OP_DIRTY_EVICT : OP_CLEAN_EVICT))
        report("eviction opcode %lld of line 0x%llx does not match the snoop answer before it",
               op, line, 0);
    }
    l->evict_op = op;
    l->evict_live = 1;
    l->evict_pulled = 0;
    l->evict_taken = l->perm != PERM_EM && l->taken_early;
    l->taken_early = 0;
    l->evict_start = t;
  } else if (op != OP_RD_CURR) {
    if (l->perm == PERM_EM)
      report("request opcode %lld for line 0x%llx at %lld while the device holds E/M",
             op, line, t);
    if (l->evict_live)
      report("request for line 0x%llx at %lld while its eviction is live", line, t, 0);
  }

  /* the access that a request serves must be outstanding */
  switch (op) {
    case OP_RD_CURR:
      if (l->reads[RD_CURR] == 0)
        report("RdCurr for line 0x%llx at %lld without a non-allocating read", line, t, 0);
      break;
    case OP_RD_SHARED:
      if (l->reads[RD_SHARED] == 0)
        report("RdShared for line 0x%llx at %lld without an allocating read that is not owned",
               line, t, 0);
      break;
    case OP_RD_OWN:
      if (l->reads[RD_OWN] == 0 && open_writes(l) == 0)
        report("RdOwn for line 0x%llx at %lld without a write or an owned read", line, t, 0);
      break;
    case OP_RD_OWN_NO_DATA:
      if (open_writes(l) == 0)
        report("RdOwnNoData for line 0x%llx at %lld without a write", line, t, 0);
      break;
    default:
      break;
  }
}

void ref_go(int cqid, int state, int host_dir, long long t) {
  req_t *r = &reqs[cqid];
  if (!r->live) {
    report("GO for CQID %lld at %lld with no request", cqid, t, 0);
    return;
  }
  line_t *l = find_line(r->line);
  r->go_seen = 1;
  l->taken_early = 0;
  int legal = 0;
  switch (r->op) {
    case OP_RD_SHARED:      legal = state == MESI_S || state == MESI_I; break;
    case OP_RD_OWN:         legal = state != MESI_S; break;
    case OP_RD_OWN_NO_DATA: legal = state == MESI_E || state == MESI_I; break;
    default:                legal = 0;
  }
  if (!legal)
    report("host sent GO state %lld for opcode %lld (CQID %lld)", state, r->op, cqid);
  if (state == MESI_E || state == MESI_M) {
    if (host_dir != PERM_EM)
      report("GO-E/M for line 0x%llx at %lld while the host directory disagrees (%lld)",
             r->line, t, host_dir);
    l->perm = PERM_EM;
    span_open(l, t);
    /* A write's completion installs M, and snoops wait for it. RdOwn with GO-E
     * is an owned read when no write to the line is open. */
    if (state == MESI_M || r->op == OP_RD_OWN_NO_DATA)
      l->dirty = DIRTY_YES;
    else if (open_writes(l) == 0)
      l->dirty = DIRTY_NO;
    else
      l->dirty = l->reads[RD_OWN] == 0 ? DIRTY_YES : DIRTY_MAYBE;
  } else if (state == MESI_S) {
    if (host_dir != PERM_S)
      report("GO-S for line 0x%llx at %lld while the host directory disagrees (%lld)",
             r->line, t, host_dir);
    lose_to(l, PERM_S, t);
  } else {
    lose_to(l, PERM_I, t);
  }
}

void ref_req_done(int cqid, long long t) {
  (void)t;
  if (cqid >= 0 && cqid < NUM_CQID) reqs[cqid].live = 0;
}

void ref_writepull(int cqid, long long t) {
  req_t *r = &reqs[cqid];
  if (!r->live || (r->op != OP_CLEAN_EVICT && r->op != OP_DIRTY_EVICT)) {
    report("WritePull for CQID %lld at %lld with no eviction", cqid, t, 0);
    return;
  }
  line_t *l = find_line(r->line);
  l->evict_pulled = 1;
  lose_to(l, PERM_I, t);
}

void ref_evict_data(int cqid, long long be, const svBitVecVal *data, long long t) {
  req_t *r = &reqs[cqid];
  if (!r->live) {
    report("pull data for CQID %lld at %lld with no eviction", cqid, t, 0);
    return;
  }
  line_t *l = find_line(r->line);
  if (l->evict_taken) {
    if (be != 0)
      report("pull data of line 0x%llx carries byte enables after a snoop took it (%lld)",
             r->line, t, 0);
  } else {
    if (be != -1)
      report("pull data of line 0x%llx has byte enables 0x%llx, expected all (%lld)",
             r->line, be, t);
    else
      ref_check(r->line, -1, data, r->start, t);
  }
}

void ref_cmp(int cqid, long long t) {
  req_t *r = &reqs[cqid];
  if (r->live) {
    line_t *l = find_line(r->line);
    l->evict_live = 0;
  }
  ref_req_done(cqid, t);
}

/* ===========================================================================
 * Victim entries
 * ===========================================================================
 */

/* Response to a snoop that finds the line's victim entry, by the victim
 * tables, or -1 when no entry of the line is live. A pulled or taken entry
 * answers RspIHitI. Any other entry answers from its state, and SnpData and
 * SnpInv take the line from it, so a later snoop before the WritePull finds
 * it taken. */
static int victim_rsp(const line_t *l, int op) {
  if (!l->evict_live) return -1;
  if (l->evict_pulled || l->evict_taken) return RSP_I_HIT_I;
  if (l->evict_op == OP_DIRTY_EVICT) return op == SNP_CUR ? RSP_V_FWD_V : RSP_I_FWD_M;
  return op == SNP_CUR ? RSP_V_HIT_V : RSP_I_HIT_SE;
}

int ref_victim_rsp(long long line, int op) { return victim_rsp(find_line(line), op); }

/* Byte enables of the pull data of the line's live entry: none once a snoop
 * took the line, all 64 otherwise. */
long long ref_victim_pull_be(long long line) {
  line_t *l = find_line(line);
  if (!l->evict_live) report("pull byte enables asked for line 0x%llx with no eviction", line, 0, 0);
  return l->evict_taken ? 0 : -1;
}

/* ===========================================================================
 * Snoops
 * ===========================================================================
 */

void ref_snoop(int uqid, int op, long long line, long long t) {
  snoop_t *s = &snoops[uqid & (NUM_UQID - 1)];
  if (s->live) report("UQID %lld reused at %lld by the host model", uqid, t, 0);
  memset(s, 0, sizeof(*s));
  s->live = 1;
  s->op = op;
  s->line = line;
  s->start = t;
}

int ref_snoop_rsp(int uqid, int rsp, long long t) {
  snoop_t *s = &snoops[uqid & (NUM_UQID - 1)];
  if (!s->live || s->rsp_seen) {
    report("response %lld with UQID %lld at %lld that has no snoop waiting", rsp, uqid, t);
    return 0;
  }
  line_t *l = find_line(s->line);
  s->rsp_seen = 1;
  int fwd = rsp == RSP_S_FWD_M || rsp == RSP_I_FWD_M || rsp == RSP_V_FWD_V;
  int entry = entry_holds(l);
  int victim = (l->evict_live && !l->evict_pulled && !l->evict_taken) ||
               (!l->evict_live && l->perm == PERM_EM);
  int legal;

  /* A snoop sent after the eviction request left the block can only find the
   * entry. An earlier one may have been decided from the cache. */
  int table = victim_rsp(l, s->op);
  if (table >= 0 && s->start > l->evict_start && rsp != table)
    report("response %lld for line 0x%llx differs from the victim tables, which give %lld", rsp,
           s->line, table);

  switch (s->op) {
    case SNP_DATA:
      legal = rsp == RSP_I_HIT_I || rsp == RSP_S_HIT_SE || rsp == RSP_S_FWD_M ||
              (victim && (rsp == RSP_I_HIT_SE || rsp == RSP_I_FWD_M));
      break;
    case SNP_INV:
      legal = rsp == RSP_I_HIT_I || rsp == RSP_I_HIT_SE || rsp == RSP_I_FWD_M;
      break;
    default:
      legal = rsp == RSP_I_HIT_I || rsp == RSP_V_HIT_V || rsp == RSP_V_FWD_V;
  }
  if (!legal)
    report("response %lld is not legal for snoop opcode %lld (line 0x%llx)", rsp, s->op,
           s->line);
  if (fwd && l->perm != PERM_EM)
    report("forwarded M data for line 0x%llx at %lld while the device held no E/M (%lld)",
           s->line, t, l->perm);
  if (rsp != RSP_I_HIT_I && l->perm == PERM_I)
    report("response %lld for line 0x%llx at %lld while the device held nothing", rsp,
           s->line, t);
  if (rsp == RSP_I_HIT_I && l->perm == PERM_EM && !l->evict_live)
    report("RspIHitI for line 0x%llx at %lld while the device held E/M and sent no eviction",
           s->line, t, 0);

  /* E and M copies and victim entries, by the snoop tables */
  if (entry && rsp == RSP_I_HIT_I)
    report("RspIHitI for line 0x%llx at %lld while its victim entry awaits WritePull",
           s->line, t, 0);
  if (entry && s->op != SNP_CUR && (rsp == RSP_S_HIT_SE || rsp == RSP_S_FWD_M))
    report("response %lld for line 0x%llx at %lld keeps a copy of a victim entry", rsp,
           s->line, t);
  if (l->perm == PERM_EM && rsp != RSP_I_HIT_I) {
    int dirty = entry ? (l->evict_op == OP_DIRTY_EVICT ? DIRTY_YES : DIRTY_NO) : l->dirty;
    if (fwd && dirty == DIRTY_NO)
      report("response %lld forwards data of line 0x%llx at %lld, which the device holds in E",
             rsp, s->line, t);
    if (!fwd && dirty == DIRTY_YES)
      report("response %lld without data for line 0x%llx at %lld, which the device holds in M",
             rsp, s->line, t);
    if (!entry && l->dirty == DIRTY_MAYBE && (fwd || open_writes(l) == 0))
      l->dirty = fwd ? DIRTY_YES : DIRTY_NO;
  }

  if ((rsp == RSP_I_HIT_SE || rsp == RSP_I_FWD_M) && !l->evict_live && l->perm == PERM_EM) {
    l->taken_early = 1;
    l->taken_dirty = fwd;
  }
  if (l->evict_live && !l->evict_pulled && (rsp == RSP_I_HIT_SE || rsp == RSP_I_FWD_M))
    l->evict_taken = 1;
  if (s->op == SNP_INV) lose_to(l, PERM_I, t);
  /* a silently dropped S copy shows as RspIHitI, also to SnpCur */
  if (s->op == SNP_CUR && rsp == RSP_I_HIT_I) lose_to(l, PERM_I, t);
  if (s->op == SNP_DATA) {
    if (rsp == RSP_I_HIT_I || rsp == RSP_I_HIT_SE || rsp == RSP_I_FWD_M)
      lose_to(l, PERM_I, t);
    else if (l->perm == PERM_EM)
      lose_to(l, PERM_S, t);
  }
  s->want_data = fwd;
  if (!fwd && s->data_seen)
    report("snoop data for line 0x%llx came with a response without data (%lld)", s->line,
           t, 0);
  if (!fwd || s->data_seen) s->live = 0;
  return fwd;
}

void ref_snoop_data(int uqid, long long be, const svBitVecVal *data, long long t) {
  snoop_t *s = &snoops[uqid & (NUM_UQID - 1)];
  if (!s->live || s->data_seen) {
    report("snoop data with UQID %lld at %lld that has no snoop waiting", uqid, t, 0);
    return;
  }
  s->data_seen = 1;
  if (be != -1)
    report("snoop data for line 0x%llx has byte enables 0x%llx (%lld)", s->line, be, t);
  ref_check(s->line, be, data, s->start, t);
  if (s->rsp_seen) s->live = 0;
}

/* ===========================================================================
 * AXI reads and the host directory
 * ===========================================================================
 */

void ref_rd_open(long long line, int kind, long long t) {
  (void)t;
  if (kind >= 0 && kind < RD_KINDS) find_line(line)->reads[kind]++;
}

void ref_rd_close(long long line, int kind, long long t) {
  line_t *l = find_line(line);
  if (kind < 0 || kind >= RD_KINDS) return;
  if (l->reads[kind] == 0)
    report("read of line 0x%llx ended at %lld with none outstanding (kind %lld)", line, t, kind);
  else
    l->reads[kind]--;
}

/* The device may hold E or M only while the host directory grants it. */
void ref_dir_check(long long line, int host_dir, long long t) {
  line_t *l = find_line(line);
  if (l->perm == PERM_EM && host_dir != PERM_EM)
    report("device holds line 0x%llx in E/M at %lld while the host directory shows %lld",
           line, t, host_dir);
}

int ref_line_state(long long line) {
  line_t *l = find_line(line);
  int dirty = entry_holds(l) ? (l->evict_op == OP_DIRTY_EVICT ? DIRTY_YES : DIRTY_NO) : l->dirty;
  if (l->perm == PERM_I) return STATE_I;
  if (l->perm == PERM_S) return STATE_S;
  return dirty == DIRTY_NO ? STATE_E : dirty == DIRTY_YES ? STATE_M : STATE_EM;
}

/* ===========================================================================
 * Reset of the block
 * ===========================================================================
 */

/* A reset drops every device copy and transaction, so each line starts again
 * from the host's memory, which the testbench hands over line by line. Lines
 * it does not name were never written to memory and keep their initial value. */
void ref_rebase(long long t) {
  for (int i = 0; i < HASH_SIZE; i++) {
    line_t *l = &lines[i];
    if (!l->used) continue;
    span_close(l, t);
    l->write_count = 0;
    l->perm = PERM_I;
    l->evict_live = 0;
    l->evict_pulled = 0;
    l->evict_taken = 0;
    l->taken_early = 0;
    l->dirty = DIRTY_NO;
    memset(l->reads, 0, sizeof(l->reads));
  }
  memset(reqs, 0, sizeof(reqs));
  memset(snoops, 0, sizeof(snoops));
}

void ref_rebase_line(long long line, const svBitVecVal *data, long long t) {
  line_t *l = find_line(line);
  write_rec_t *w = add_write(l);
  w->handle = 0;
  w->start = t;
  w->end = t;
  w->be = ~0ull;
  for (int b = 0; b < LINE_BYTES; b++) w->data[b] = get_byte(data, b);
}

int ref_final(void) {
  for (int i = 0; i < NUM_UQID; i++)
    if (snoops[i].live)
      report("snoop UQID %lld to line 0x%llx never completed (rsp seen %lld)", i,
             snoops[i].line, snoops[i].rsp_seen);
  return error_count;
}

#ifdef __cplusplus
}
#endif
