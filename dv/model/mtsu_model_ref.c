/* ==========================================================================
 * mtsu_model_ref.c : reference capture and PPS output models
 * ========================================================================== */

#include <math.h>
#include <stdint.h>
#include <string.h>

#include "mtsu_model.h"
#include "mtsu_model_ref.h"

/* ==========================================================================
 * Types
 * ========================================================================== */

#define CORE_NS   (1000.0 / MTSU_MODEL_CORE_MHZ)
#define NEVER     1e300
#define TWO_PI    6.283185307179586

typedef struct {
  int    active;
  int    glitch;
  int    fell;
  int    code;
  double t;        /* true rising edge, simulation ns */
  double tb_true;  /* time base at the true edge */
  double capture;  /* C with the table in force */
} candidate_t;

/* ==========================================================================
 * State
 * ========================================================================== */

static uint64_t rng_state = 0x9E3779B97F4A7C15ULL;

/* converter */
static int      tdc_ready;
static int      table_ready;
static int      tdc_ideal;
static double   tdc_bound[MTSU_REF_CODES + 1];

/* time base anchor */
static double   tb_anchor_t;
static double   tb_anchor_ns;
static long long tb_anchor_edge;
static int      conv_epoch;

/* settings */
static double   period = 1e9;
static double   window = 200000.0;
static double   min_width = 100.0;
static double   guard = 1000.0;
static int      reanchor_k = 3;
static int      pps_en;

/* validation */
static candidate_t cand;
static int      anchored;
static double   expect_x;
static int      run;
static double   run_last;

/* calibration */
static double   table[MTSU_REF_CODES];
static int      cal_busy;
static int      cal_valid;
static int      cal_log2;
static int      cal_edges;
static int      hist[MTSU_REF_CODES];

/* mailbox */
static int      mbx_en;
static int      mbx_have_prev;
static int      mbx_prev;

/* results */
static int      counters[MTSU_REF_COUNTERS];
static int      events;
static int      last_code;
static double   acc_capture;
static double   acc_true_tb;
static double   acc_offset;
static double   acc_true_offset;
static double   acc_true_ns;

/* ==========================================================================
 * Generator
 * ========================================================================== */

static uint64_t next_u64(uint64_t *s)
{
  uint64_t z = (*s += 0x9E3779B97F4A7C15ULL);

  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ULL;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBULL;
  return z ^ (z >> 31);
}

static double unit_of(uint64_t *s)
{
  return (double)(next_u64(s) >> 11) / 9007199254740992.0;
}

double mtsu_model_ref_uniform(void)
{
  return unit_of(&rng_state);
}

/* ==========================================================================
 * Converter
 * ========================================================================== */

static void ideal_table(void);

/* The driver may run before a test calls mtsu_model_ref_init. */
static void ensure_ready(void)
{
  if (!tdc_ready) {
    mtsu_model_ref_tdc_ideal();
  }
  if (!table_ready) {
    ideal_table();
  }
}

static void ideal_table(void)
{
  int c;

  for (c = 0; c < MTSU_REF_CODES; c++) {
    table[c] = (c + 0.5) / MTSU_REF_CODES;
  }
  table_ready = 1;
}

void mtsu_model_ref_tdc_ideal(void)
{
  int c;

  for (c = 0; c <= MTSU_REF_CODES; c++) {
    tdc_bound[c] = (double)c / MTSU_REF_CODES;
  }
  tdc_ideal = 1;
  tdc_ready = 1;
}

/* Widths follow one period of a sine (60 % of max_dnl) plus a uniform part
 * (40 %), so the integral nonlinearity builds up to many bins mid-range and
 * the ideal table is far off. Missing codes have zero width. */
void mtsu_model_ref_tdc_dnl(int seed, double max_dnl, int missing)
{
  uint64_t s = 0xD1B54A32D192ED03ULL ^ (uint64_t)(uint32_t)seed;
  double width[MTSU_REF_CODES];
  double sum = 0.0;
  int c;
  int m;

  for (c = 0; c < MTSU_REF_CODES; c++) {
    double shape = sin(TWO_PI * (c + 0.5) / MTSU_REF_CODES);
    width[c] = 1.0 + max_dnl * (0.6 * shape + 0.4 * (2.0 * unit_of(&s) - 1.0));
  }
  for (m = 0; m < missing; m++) {
    c = 1 + (int)(unit_of(&s) * (MTSU_REF_CODES - 2));
    width[c] = 0.0;
  }
  for (c = 0; c < MTSU_REF_CODES; c++) {
    sum += width[c];
  }
  tdc_bound[0] = 0.0;
  for (c = 0; c < MTSU_REF_CODES; c++) {
    tdc_bound[c + 1] = tdc_bound[c] + width[c] / sum;
  }
  tdc_bound[MTSU_REF_CODES] = 1.0;
  tdc_ideal = 0;
  tdc_ready = 1;
}

int mtsu_model_ref_tdc_is_ideal(void)
{
  return tdc_ideal;
}

double mtsu_model_ref_tdc_width(int code)
{
  ensure_ready();
  return (tdc_bound[code + 1] - tdc_bound[code]) * MTSU_REF_CODES;
}

long long mtsu_model_ref_edge_after(double t_ns)
{
  return (long long)floor(t_ns / CORE_NS) + 1;
}

/* The code is that of the bin holding d / T, d being the interval from the
 * edge to the next rising core edge, in (0, T]. */
int mtsu_model_ref_code_at(double t_ns)
{
  long long n = mtsu_model_ref_edge_after(t_ns);
  double x = ((double)n * CORE_NS - t_ns) / CORE_NS;
  int lo = 0;
  int hi = MTSU_REF_CODES - 1;

  ensure_ready();
  while (lo < hi) {
    int mid = (lo + hi + 1) / 2;
    if (tdc_bound[mid] <= x) {
      lo = mid;
    } else {
      hi = mid - 1;
    }
  }
  while (lo > 0 && tdc_bound[lo + 1] <= tdc_bound[lo]) {
    lo--;
  }
  return lo;
}

/* ==========================================================================
 * Time base
 * ========================================================================== */

void mtsu_model_ref_tb_anchor(double t_ns, long long tbase)
{
  tb_anchor_t = t_ns;
  tb_anchor_ns = (double)tbase / 65536.0;
  tb_anchor_edge = llround(t_ns / CORE_NS);
}

double mtsu_model_ref_tb_at(double t_ns)
{
  return tb_anchor_ns + mtsu_model_tb_span(tb_anchor_t, t_ns);
}

static double tb_edge(long long n)
{
  return tb_anchor_ns + mtsu_model_tb_span((double)tb_anchor_edge * CORE_NS, (double)n * CORE_NS);
}

void mtsu_model_ref_set_epoch(int epoch)
{
  conv_epoch = epoch & 0xFFFF;
}

double mtsu_model_ref_time_of_tod(double now_ns, double tod_ns, int epoch)
{
  double ratio = mtsu_model_rate_ns() / CORE_NS;

  return now_ns + (tod_ns - mtsu_model_tod_at(now_ns, epoch)) / ratio;
}

/* offset modulo the period, to the nearest multiple */
static double wrap_offset(double tod_ns)
{
  double r = fmod(tod_ns, period);

  if (r < 0.0) {
    r += period;
  }
  if (r > period / 2.0) {
    r -= period;
  }
  return r;
}

/* ==========================================================================
 * Setup
 * ========================================================================== */

static void clear_anchor(void)
{
  anchored = 0;
  run = 0;
  cand.active = 0;
}

void mtsu_model_ref_reset(void)
{
  pps_en = 0;
  period = 1e9;
  window = 200000.0;
  min_width = 100.0;
  guard = 1000.0;
  reanchor_k = 3;
  clear_anchor();
  ideal_table();
  cal_busy = 0;
  cal_valid = 0;
  cal_log2 = 12;
  cal_edges = 0;
  mbx_en = 0;
  mbx_have_prev = 0;
  mbx_prev = 0;
  memset(counters, 0, sizeof(counters));
  events = 0;
  last_code = 0;
  acc_capture = 0.0;
  acc_true_tb = 0.0;
  acc_offset = 0.0;
  acc_true_offset = 0.0;
  acc_true_ns = 0.0;
}

void mtsu_model_ref_init(int seed)
{
  rng_state = 0x9E3779B97F4A7C15ULL ^ ((uint64_t)(uint32_t)seed << 17);
  mtsu_model_ref_tdc_ideal();
  conv_epoch = 0;
  mtsu_model_ref_reset();
}

void mtsu_model_ref_config(int period_ns, int window_ns, int min_width_ns, int guard_ns,
                           int reanchor)
{
  period = (double)period_ns;
  window = (double)(unsigned)window_ns;
  min_width = (double)(unsigned)min_width_ns;
  guard = (double)(unsigned)guard_ns;
  reanchor_k = reanchor;
}

void mtsu_model_ref_enable(int on)
{
  if (!on) {
    clear_anchor();
  }
  pps_en = on;
}

/* ==========================================================================
 * Validation
 * ========================================================================== */

static void count_event(int which, int event)
{
  counters[which]++;
  events |= event;
}

static void accept(int reanchor)
{
  double tod_true = mtsu_model_tod_at(cand.t, conv_epoch);

  count_event(MTSU_REF_CNT_ACCEPT, MTSU_REF_EV_ACCEPT);
  if (reanchor) {
    count_event(MTSU_REF_CNT_REANCHOR, MTSU_REF_EV_REANCHOR);
  }
  anchored = 1;
  expect_x = cand.capture + period;
  run = 0;
  acc_capture = cand.capture;
  acc_true_tb = cand.tb_true;
  acc_true_ns = cand.t;
  acc_true_offset = wrap_offset(tod_true);
  acc_offset = wrap_offset(tod_true + (cand.capture - cand.tb_true));
}

/* The K-th candidate of a run is accepted, so it is not counted early. */
static void decide(void)
{
  cand.active = 0;
  if (cand.glitch) {
    count_event(MTSU_REF_CNT_GLITCH, MTSU_REF_EV_GLITCH);
  } else if (!anchored || fabs(cand.capture - expect_x) <= window) {
    accept(0);
  } else {
    if (run > 0 && fabs(cand.capture - (run_last + period)) <= window) {
      run++;
    } else {
      run = 1;
    }
    run_last = cand.capture;
    if (run >= reanchor_k) {
      accept(1);
    } else {
      count_event(MTSU_REF_CNT_EARLY, MTSU_REF_EV_EARLY);
    }
  }
}

/* A candidate inside the window whose guard time runs past X + PPS_WINDOW
 * holds the missing decision until it is decided, so a pulse late in the
 * window is accepted rather than taken as missing and then early. */
void mtsu_model_ref_advance(double t_ns)
{
  double now = mtsu_model_ref_tb_at(t_ns);

  for (;;) {
    double due_decide = cand.active ? cand.tb_true + guard : NEVER;
    double due_missing = (pps_en && anchored && !cal_busy) ? expect_x + window : NEVER;

    if (cand.active && anchored && fabs(cand.capture - expect_x) <= window &&
        due_missing < due_decide) {
      due_missing = due_decide;
    }
    if (due_decide <= due_missing && due_decide <= now) {
      decide();
    } else if (due_missing < due_decide && due_missing <= now) {
      count_event(MTSU_REF_CNT_MISSING, MTSU_REF_EV_MISSING);
      expect_x += period;
    } else {
      break;
    }
  }
}

static void cal_finish(void)
{
  int total = 0;
  int c;

  for (c = 0; c < MTSU_REF_CODES; c++) {
    table[c] = (2.0 * total + hist[c]) / (double)(1 << (cal_log2 + 1));
    total += hist[c];
  }
  cal_busy = 0;
  cal_valid = 1;
  count_event(MTSU_REF_CNT_CAL_DONE, MTSU_REF_EV_CAL_DONE);
  clear_anchor();
}

void mtsu_model_ref_rise(double t_ns)
{
  long long n;

  ensure_ready();
  mtsu_model_ref_advance(t_ns);
  last_code = mtsu_model_ref_code_at(t_ns);
  if (cal_busy) {
    hist[last_code]++;
    if (++cal_edges == (1 << cal_log2)) {
      cal_finish();
    }
    return;
  }
  if (!pps_en) {
    return;
  }
  if (cand.active) {
    cand.glitch = 1;
    return;
  }
  n = mtsu_model_ref_edge_after(t_ns);
  cand.active = 1;
  cand.glitch = 0;
  cand.fell = 0;
  cand.code = last_code;
  cand.t = t_ns;
  cand.tb_true = mtsu_model_ref_tb_at(t_ns);
  cand.capture = tb_edge(n) - table[last_code] * mtsu_model_rate_at_edge(n - 1);
}

void mtsu_model_ref_fall(double t_ns)
{
  mtsu_model_ref_advance(t_ns);
  if (cand.active && !cand.fell) {
    cand.fell = 1;
    if (mtsu_model_ref_tb_at(t_ns) - cand.tb_true < min_width) {
      cand.glitch = 1;
    }
  }
}

/* ==========================================================================
 * Calibration
 * ========================================================================== */

void mtsu_model_ref_cal_start(int log2)
{
  cal_log2 = log2 < 8 ? 8 : (log2 > 16 ? 16 : log2);
  memset(hist, 0, sizeof(hist));
  cal_edges = 0;
  cal_busy = 1;
  cand.active = 0;
}

void mtsu_model_ref_cal_abort(void)
{
  if (cal_busy) {
    cal_busy = 0;
    clear_anchor();
  }
}

/* ==========================================================================
 * Host mailbox
 * ========================================================================== */

void mtsu_model_ref_mbx_enable(int on)
{
  if (on && !mbx_en) {
    mbx_have_prev = 0;
  }
  mbx_en = on;
}

/* 1 accepted, 0 rejected, -1 mailbox disabled */
int mtsu_model_ref_mbx_commit(int seq)
{
  int ok;

  if (!mbx_en) {
    return -1;
  }
  seq &= 0xFFFF;
  ok = !mbx_have_prev || seq == ((mbx_prev + 1) & 0xFFFF);
  mbx_have_prev = 1;
  mbx_prev = seq;
  if (ok) {
    count_event(MTSU_REF_CNT_MBX_ACCEPT, MTSU_REF_EV_MBX_ACCEPT);
  } else {
    count_event(MTSU_REF_CNT_MBX_REJECT, MTSU_REF_EV_MBX_REJECT);
  }
  return ok;
}

/* ==========================================================================
 * Results
 * ========================================================================== */

int mtsu_model_ref_count(int which)
{
  return counters[which];
}

int mtsu_model_ref_events(void)
{
  return events;
}

void mtsu_model_ref_clear_events(int mask)
{
  events &= ~mask;
}

int mtsu_model_ref_anchored(void)
{
  return anchored;
}

int mtsu_model_ref_run(void)
{
  return run;
}

int mtsu_model_ref_cal_busy(void)
{
  return cal_busy;
}

int mtsu_model_ref_cal_valid(void)
{
  return cal_valid;
}

int mtsu_model_ref_cal_edges(void)
{
  return cal_edges;
}

int mtsu_model_ref_last_code(void)
{
  return last_code;
}

double mtsu_model_ref_table(int code)
{
  return table[code];
}

double mtsu_model_ref_capture_of(double t_ns, int code)
{
  long long n = mtsu_model_ref_edge_after(t_ns);

  ensure_ready();
  return tb_edge(n) - table[code & (MTSU_REF_CODES - 1)] * mtsu_model_rate_at_edge(n - 1);
}

double mtsu_model_ref_capture(void)
{
  return acc_capture;
}

double mtsu_model_ref_true_tb(void)
{
  return acc_true_tb;
}

double mtsu_model_ref_offset(void)
{
  return acc_offset;
}

double mtsu_model_ref_true_offset(void)
{
  return acc_true_offset;
}

double mtsu_model_ref_true_ns(void)
{
  return acc_true_ns;
}

/* ==========================================================================
 * PPS output
 * ========================================================================== */

/* Exact model of the PPS output of sections 7.2 and 7.4, edge by edge, in
 * units of 2^-40 ns. The time base advances on edge n + 1 by the applied
 * rate R(n), the rate register clamped to the nominal rate plus or minus
 * the rate limit as they stand after edge n - 32 (sections 7.1 and 5.2).
 * The time of day is the time base plus the sum of the landed steps. */

typedef __int128 pps_wide_t;

#define PPS_FRAC_BITS      40
#define PPS_LAND_EDGES     58
#define PPS_RATE_EDGES     32
#define PPS_REPLACE_CYCLES 33
#define PPS_DEFER_CYCLES   36
#define PPS_WIDTH_LEAD     14
#define PPS_RESET_SKIP     200
#define PPS_MAX_WRITES     256
#define PPS_MAX_SEARCHES   64
#define PPS_MAX_EVENTS     8192
#define PPS_MAX_SEGMENTS   256
#define PPS_REGS           6
#define PPS_LIMIT_RESET    0x0B65C6D6LL

typedef struct {
  long long edge;
  long long value;
} pps_write_t;

/* one applied rate from edge on, with the time base at that edge */
typedef struct {
  long long  edge;
  pps_wide_t tb;
  long long  rate;
} pps_segment_t;

typedef struct {
  long long  begin;
  long long  period;
  int        for_step;
  int        cancelled;
  pps_wide_t delta;
} pps_search_t;

typedef struct {
  long long  release;
  long long  start;
  long long  edge;
  pps_wide_t offset;
  long long  period;
  long long  last_begun_period;
  long long  last_step;
  long long  period_due[PPS_MAX_SEARCHES];
  int        period_due_count;
  int        high;
  pps_wide_t fall_tb;

  long long    reset_value[PPS_REGS];
  pps_write_t  writes[PPS_REGS][PPS_MAX_WRITES];
  int          write_count[PPS_REGS];
  pps_segment_t segments[PPS_MAX_SEGMENTS];
  int          segment_count;
  pps_search_t searches[PPS_MAX_SEARCHES];
  int          search_count;

  long long  event_edge[PPS_MAX_EVENTS];
  int        event_level[PPS_MAX_EVENTS];
  int        event_code[PPS_MAX_EVENTS];
  int        event_count;
  int        ambiguous;
} pps_model_t;

static pps_model_t pps;

/* reset values of RATE and NOMINAL are both rate */
void mtsu_pps_model_start(long long release_edge, long long rate)
{
  memset(&pps, 0, sizeof(pps));
  pps.reset_value[MTSU_PPS_PERIOD] = 1000000000LL;
  pps.reset_value[MTSU_PPS_WIDTH] = 100000LL;
  pps.reset_value[MTSU_PPS_DELAY] = 0x28FLL;
  pps.reset_value[MTSU_PPS_RATE] = rate;
  pps.reset_value[MTSU_PPS_NOMINAL] = rate;
  pps.reset_value[MTSU_PPS_LIMIT] = PPS_LIMIT_RESET;
  pps.release = release_edge;
  pps.start = release_edge;
  pps.edge = release_edge - 1;
  pps.segments[0].edge = release_edge;
  pps.segments[0].tb = 0;
  pps.segments[0].rate = rate;
  pps.segment_count = 1;
  pps.period = pps.reset_value[MTSU_PPS_PERIOD];
  pps.last_begun_period = -1;
  pps.last_step = -1000000;
}

/* first edge at which the time base has advanced, from a snapshot of the
 * visible time base (48.16) taken at edge n */
long long mtsu_pps_model_anchor(long long n, long long tb_visible)
{
  pps_wide_t scaled = (pps_wide_t)tb_visible << (PPS_FRAC_BITS - 16);
  long long  rate = pps.segments[0].rate;
  long long  cycles = (long long)((scaled + rate - 1) / rate);
  int        i;

  pps.start = n - cycles;
  pps.segments[0].edge = pps.start;
  for (i = 1; i < pps.segment_count; i++) {
    pps_segment_t *prior = &pps.segments[i - 1];

    pps.segments[i].tb = prior->tb + (pps_wide_t)(pps.segments[i].edge - prior->edge) * prior->rate;
  }
  return pps.start;
}

static long long pps_reg_at(int reg, long long edge)
{
  long long value = pps.reset_value[reg];
  int i;

  for (i = 0; i < pps.write_count[reg]; i++) {
    if (pps.writes[reg][i].edge <= edge) {
      value = pps.writes[reg][i].value;
    }
  }
  return value;
}

/* rate register clamped to the nominal rate plus or minus the limit */
static long long pps_applied(long long edge)
{
  long long rate = pps_reg_at(MTSU_PPS_RATE, edge);
  long long nominal = pps_reg_at(MTSU_PPS_NOMINAL, edge);
  long long limit = pps_reg_at(MTSU_PPS_LIMIT, edge);

  if (rate > nominal + limit) {
    return nominal + limit;
  }
  if (rate < nominal - limit) {
    return nominal - limit;
  }
  return rate;
}

/* A rate register write that takes effect at edge w gives R(w + 32) the
 * new value. Writes arrive in the order in which they take effect. */
static void pps_rate_change(long long write_edge)
{
  pps_segment_t *last = &pps.segments[pps.segment_count - 1];
  long long      rate = pps_applied(write_edge);
  long long      edge = write_edge + PPS_RATE_EDGES;

  if (edge <= last->edge) {
    last->rate = rate;
    return;
  }
  if (pps.segment_count == PPS_MAX_SEGMENTS) {
    return;
  }
  pps.segments[pps.segment_count].edge = edge;
  pps.segments[pps.segment_count].tb = last->tb + (pps_wide_t)(edge - last->edge) * last->rate;
  pps.segments[pps.segment_count].rate = rate;
  pps.segment_count++;
}

static const pps_segment_t *pps_segment_at(long long n)
{
  int i = pps.segment_count - 1;

  while (i > 0 && pps.segments[i].edge > n) {
    i--;
  }
  return &pps.segments[i];
}

/* applied rate R(n), ns per cycle with 40 fraction bits */
long long mtsu_pps_model_rate(long long n)
{
  return pps_segment_at(n)->rate;
}

/* The edge from which the last rate change holds, solved from the visible
 * time base (48.16) at a later edge n and searched from edge first to edge
 * last. The change is moved to that edge, which must come before any edge
 * modelled since. It returns -1 when no edge of the search gives that time
 * base, or the change left the rate as it was. */
long long mtsu_pps_model_rate_align(long long n, long long tb_visible, long long first,
                                    long long last)
{
  pps_segment_t *change;
  pps_segment_t *prior;
  long long      edge;

  if (pps.segment_count < 2) {
    return -1;
  }
  change = &pps.segments[pps.segment_count - 1];
  prior = &pps.segments[pps.segment_count - 2];
  if (change->rate == prior->rate) {
    return -1;
  }
  for (edge = first > prior->edge ? first : prior->edge + 1; edge <= last && edge <= n; edge++) {
    pps_wide_t at_change = prior->tb + (pps_wide_t)(edge - prior->edge) * prior->rate;
    pps_wide_t at_n = at_change + (pps_wide_t)(n - edge) * change->rate;

    if ((long long)(at_n >> (PPS_FRAC_BITS - 16)) == tb_visible) {
      change->edge = edge;
      change->tb = at_change;
      return edge;
    }
  }
  return -1;
}

/* a register write taking effect at edge w */
void mtsu_pps_model_write(int reg, long long edge, long long value)
{
  if (reg < 0 || reg >= PPS_REGS || pps.write_count[reg] == PPS_MAX_WRITES) {
    return;
  }
  pps.writes[reg][pps.write_count[reg]].edge = edge;
  pps.writes[reg][pps.write_count[reg]].value = value;
  pps.write_count[reg]++;
  if (reg >= MTSU_PPS_RATE) {
    pps_rate_change(edge);
  }
  if (reg == MTSU_PPS_PERIOD && pps.period_due_count < PPS_MAX_SEARCHES) {
    long long begin = edge + 1;

    if (begin >= pps.last_step + 1 && begin <= pps.last_step + PPS_DEFER_CYCLES) {
      begin = pps.last_step + PPS_DEFER_CYCLES + 1;
    }
    pps.period_due[pps.period_due_count++] = begin;
  }
}

static void pps_begin(long long cycle, int for_step, pps_wide_t delta)
{
  pps_search_t *s;
  int i;

  for (i = 0; i < pps.search_count; i++) {
    pps_search_t *old = &pps.searches[i];

    if (!old->for_step && !old->cancelled && cycle > old->begin &&
        cycle - old->begin <= PPS_REPLACE_CYCLES) {
      old->cancelled = 1;
    }
  }
  if (pps.search_count == PPS_MAX_SEARCHES) {
    return;
  }
  s = &pps.searches[pps.search_count++];
  s->begin = cycle;
  s->period = pps_reg_at(MTSU_PPS_PERIOD, cycle - 1);
  s->for_step = for_step;
  s->cancelled = 0;
  s->delta = delta;
  pps.last_begun_period = s->period;
}

/* a step requested at edge s (the ISSUE write taking effect), signed */
void mtsu_pps_model_step(long long edge, int neg, long long sec, long long ns)
{
  pps_wide_t amount = ((pps_wide_t)sec * 1000000000 + ns) << PPS_FRAC_BITS;
  int        i;

  pps.last_step = edge;
  for (i = 0; i < pps.period_due_count; i++) {
    if (pps.period_due[i] >= edge + 1 && pps.period_due[i] <= edge + PPS_DEFER_CYCLES) {
      pps.period_due[i] = edge + PPS_DEFER_CYCLES + 1;
    }
  }
  if (pps.search_count < PPS_MAX_SEARCHES) {
    pps_search_t *s = &pps.searches[pps.search_count];

    /* begun in cycle s + 1, once the edges before it are modelled */
    s->begin = -(edge + 1);
    s->delta = neg ? -amount : amount;
    s->for_step = 1;
    s->cancelled = 0;
    pps.search_count++;
  }
}

static pps_wide_t pps_tb(long long n)
{
  const pps_segment_t *segment = pps_segment_at(n);

  if (n <= pps.start) {
    return 0;
  }
  return segment->tb + (pps_wide_t)(n - segment->edge) * segment->rate;
}

static void pps_event(long long n, int level, int code)
{
  if (pps.event_count < PPS_MAX_EVENTS) {
    pps.event_edge[pps.event_count] = n;
    pps.event_level[pps.event_count] = level;
    pps.event_code[pps.event_count] = code;
    pps.event_count++;
  }
}

static void pps_edge(long long n)
{
  pps_wide_t tb;
  pps_wide_t tod;
  pps_wide_t step;
  pps_wide_t tick;
  pps_wide_t period;
  int        fell = 0;
  int        i;

  /* searches that begin in the cycle ending at edge n */
  if (n == pps.release) {
    pps_begin(n, 0, 0);
  }
  for (i = 0; i < pps.search_count; i++) {
    pps_search_t *s = &pps.searches[i];

    if (s->for_step && s->begin == -n) {
      pps_search_t copy = *s;
      int j;

      /* keep begin order, so drop the placeholder and append */
      for (j = i; j + 1 < pps.search_count; j++) {
        pps.searches[j] = pps.searches[j + 1];
      }
      pps.search_count--;
      pps_begin(n, 1, copy.delta);
      i--;
    }
  }
  for (i = 0; i < pps.period_due_count; i++) {
    if (pps.period_due[i] == n &&
        pps_reg_at(MTSU_PPS_PERIOD, n - 1) != pps.last_begun_period) {
      pps_begin(n, 0, 0);
    }
    if (pps.period_due[i] <= n) {
      pps.period_due[i--] = pps.period_due[--pps.period_due_count];
    }
  }

  /* searches that land on edge n, then drop the finished ones */
  for (i = 0; i < pps.search_count; i++) {
    pps_search_t *s = &pps.searches[i];

    if (s->begin > 0 && !s->cancelled && s->begin + PPS_LAND_EDGES == n) {
      pps.period = s->period;
      pps.offset += s->delta;
    }
  }
  for (i = 0; i < pps.search_count; i++) {
    if (pps.searches[i].begin > 0 && pps.searches[i].begin + PPS_LAND_EDGES <= n) {
      pps.searches[i] = pps.searches[pps.search_count - 1];
      pps.search_count--;
      i--;
    }
  }

  /* time of day at edge n and its advance to edge n + 1 */
  tb = pps_tb(n);
  tod = tb + pps.offset;
  step = n >= pps.start ? mtsu_pps_model_rate(n) : 0;

  if (pps.high && tb < pps.fall_tb && pps.fall_tb <= tb + step) {
    pps.high = 0;
    fell = 1;
  }

  period = (pps_wide_t)pps.period << PPS_FRAC_BITS;
  if (period > 0 && step > 0) {
    pps_wide_t whole = tod >= 0 ? tod / period : -((-tod + period - 1) / period);

    tick = (whole + 1) * period;
    if (tick <= tod + step && !pps.high) {
      long long  width = pps_reg_at(MTSU_PPS_WIDTH, n - PPS_WIDTH_LEAD);
      long long  delay = pps_reg_at(MTSU_PPS_DELAY, n - PPS_WIDTH_LEAD);
      pps_wide_t rest = tick - tod;
      long long  code = delay > 0 ? (long long)(rest / ((pps_wide_t)delay << 24)) : 255;

      if (code > 255) {
        code = 255;
      }
      pps.high = 1;
      pps.fall_tb = tb + rest + ((pps_wide_t)width << PPS_FRAC_BITS);
      if (n < pps.release + PPS_RESET_SKIP) {
        pps.ambiguous++;
      }
      pps_event(n, fell ? 2 : 1, (int)code);
      fell = 0;
    }
  }
  if (fell) {
    pps_event(n, 0, 0);
  }
}

/* model every edge up to and including edge n */
void mtsu_pps_model_run(long long n)
{
  while (pps.edge < n) {
    pps.edge++;
    pps_edge(pps.edge);
  }
}

/* Look-ahead on a copy of the model with no further writes or steps. The
 * tests use it to place a request on a chosen edge. */
static pps_model_t pps_saved;

/* time of day at a future edge n, ns with 16 fraction bits */
long long mtsu_pps_model_peek_tod(long long n)
{
  long long value;

  pps_saved = pps;
  mtsu_pps_model_run(n);
  value = mtsu_pps_model_tod(n);
  pps = pps_saved;
  return value;
}

/* the edge n at or after from where ToD(n) < tick <= ToD(n) + rate, for a
 * tick in whole ns, or -1 if the time of day passes it otherwise */
long long mtsu_pps_model_peek_reach(long long from, long long tick_ns)
{
  pps_wide_t tick = (pps_wide_t)tick_ns << PPS_FRAC_BITS;
  long long  found = -1;
  long long  n;

  pps_saved = pps;
  mtsu_pps_model_run(from - 1);
  for (n = from; n < from + 4000000; n++) {
    pps_wide_t tod;

    mtsu_pps_model_run(n);
    tod = pps_tb(n) + pps.offset;
    if (tod < tick && tick <= tod + mtsu_pps_model_rate(n)) {
      found = n;
      break;
    }
    if (tod >= tick) {
      break;
    }
  }
  pps = pps_saved;
  return found;
}

/* the first rise of pps_out at or after edge from, or -1 */
long long mtsu_pps_model_peek_rise(long long from, long long limit)
{
  long long found = -1;
  int       i;

  pps_saved = pps;
  mtsu_pps_model_run(from + limit);
  for (i = 0; i < pps.event_count; i++) {
    if (pps.event_edge[i] >= from && pps.event_level[i] != 0) {
      found = pps.event_edge[i];
      break;
    }
  }
  pps = pps_saved;
  return found;
}

/* Transitions of pps_out: level 1 a rise, 0 a fall, 2 a rise on the edge
 * of the previous fall, where pps_out stays high */
int mtsu_pps_model_events(void)
{
  return pps.event_count;
}

void mtsu_pps_model_event(int i, long long *edge, int *level, int *code)
{
  *edge = pps.event_edge[i];
  *level = pps.event_level[i];
  *code = pps.event_code[i];
}

/* time of day at edge n in ns with 16 fraction bits, as the design shows it */
long long mtsu_pps_model_tod(long long n)
{
  pps_wide_t tod = pps_tb(n) + pps.offset;

  return (long long)(tod >> 24);
}

long long mtsu_pps_model_period(void)
{
  return pps.period;
}

int mtsu_pps_model_ambiguous(void)
{
  return pps.ambiguous;
}
