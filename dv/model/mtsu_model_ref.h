/* ==========================================================================
 * mtsu_model_ref.h : reference capture reference model
 * ========================================================================== */

#ifndef MTSU_MODEL_REF_H
#define MTSU_MODEL_REF_H

#ifdef __cplusplus
extern "C" {
#endif

/* ==========================================================================
 * Constants
 * ========================================================================== */

#define MTSU_REF_CODES        256

/* event bits, in the layout of REF_IRQ_STATUS */
#define MTSU_REF_EV_ACCEPT     0x001
#define MTSU_REF_EV_MISSING    0x002
#define MTSU_REF_EV_EARLY      0x004
#define MTSU_REF_EV_GLITCH     0x008
#define MTSU_REF_EV_REANCHOR   0x010
#define MTSU_REF_EV_MBX_ACCEPT 0x020
#define MTSU_REF_EV_MBX_REJECT 0x040
#define MTSU_REF_EV_CAL_DONE   0x080

/* counters, in register order from ACCEPT_CNT */
#define MTSU_REF_CNT_ACCEPT        0
#define MTSU_REF_CNT_MISSING       1
#define MTSU_REF_CNT_EARLY         2
#define MTSU_REF_CNT_GLITCH        3
#define MTSU_REF_CNT_REANCHOR      4
#define MTSU_REF_CNT_MBX_ACCEPT    5
#define MTSU_REF_CNT_MBX_REJECT    6
#define MTSU_REF_CNT_MBX_OVERWRITE 7
#define MTSU_REF_CNT_CAL_DONE      8
#define MTSU_REF_COUNTERS          9

/* ==========================================================================
 * Setup
 * ========================================================================== */

/* seeds the generator, restores the ideal converter and clears all state */
void   mtsu_model_ref_init(int seed);

/* core reset: the block's state, not the converter or the generator */
void   mtsu_model_ref_reset(void);

/* uniform in [0, 1), one sequence for both simulators */
double mtsu_model_ref_uniform(void);

/* ==========================================================================
 * Time-to-digital converter
 * ========================================================================== */

void   mtsu_model_ref_tdc_ideal(void);
void   mtsu_model_ref_tdc_dnl(int seed, double max_dnl, int missing);
int    mtsu_model_ref_tdc_is_ideal(void);
double mtsu_model_ref_tdc_width(int code);

/* code of a true edge at t_ns, and the next rising core edge after it */
int    mtsu_model_ref_code_at(double t_ns);
long long mtsu_model_ref_edge_after(double t_ns);

/* ==========================================================================
 * Time base and time of day
 * ========================================================================== */

/* snapshot of the time base (48.16) taken at core edge time t_ns */
void   mtsu_model_ref_tb_anchor(double t_ns, long long tbase);
double mtsu_model_ref_tb_at(double t_ns);
void   mtsu_model_ref_set_epoch(int epoch);

/* simulation time at which the time of day of an epoch reads tod_ns */
double mtsu_model_ref_time_of_tod(double now_ns, double tod_ns, int epoch);

/* ==========================================================================
 * PPS validation and calibration
 * ========================================================================== */

void   mtsu_model_ref_config(int period, int window, int min_width, int guard,
                             int reanchor);
void   mtsu_model_ref_enable(int on);
void   mtsu_model_ref_cal_start(int log2);
void   mtsu_model_ref_cal_abort(void);

/* true transitions of the reference, in time order */
void   mtsu_model_ref_rise(double t_ns);
void   mtsu_model_ref_fall(double t_ns);

/* decides every candidate and missing pulse due by t_ns */
void   mtsu_model_ref_advance(double t_ns);

/* ==========================================================================
 * Host mailbox
 * ========================================================================== */

void   mtsu_model_ref_mbx_enable(int on);
int    mtsu_model_ref_mbx_commit(int seq);

/* ==========================================================================
 * Results
 * ========================================================================== */

int    mtsu_model_ref_count(int which);
int    mtsu_model_ref_events(void);
void   mtsu_model_ref_clear_events(int mask);
int    mtsu_model_ref_anchored(void);
int    mtsu_model_ref_run(void);
int    mtsu_model_ref_cal_busy(void);
int    mtsu_model_ref_cal_valid(void);
int    mtsu_model_ref_cal_edges(void);
int    mtsu_model_ref_last_code(void);
double mtsu_model_ref_table(int code);

/* last accepted pulse: capture with the table in force, true instant on the
 * time base, offset of that capture and offset of the true instant (ns) */
double mtsu_model_ref_capture(void);

/* C = E(n) - f(c) x R(n - 1) for a pulse at t_ns with code c, the table in
 * force and the rates given to mtsu_model_set_rate */
double mtsu_model_ref_capture_of(double t_ns, int code);
double mtsu_model_ref_true_tb(void);
double mtsu_model_ref_offset(void);
double mtsu_model_ref_true_offset(void);
double mtsu_model_ref_true_ns(void);

/* ==========================================================================
 * PPS output rate
 * ========================================================================== */

/* rate registers of mtsu_pps_model_write, beside those of mtsu_model.h,
 * with RATE and NOMINAL as 44-bit words */
#define MTSU_PPS_RATE          3
#define MTSU_PPS_NOMINAL       4
#define MTSU_PPS_LIMIT         5

/* applied rate R(n) at edge n, ns per cycle with 40 fraction bits */
long long mtsu_pps_model_rate(long long n);

/* moves the last rate change to the edge that gives the visible time base
 * (48.16) at edge n, searched from first to last, or returns -1 */
long long mtsu_pps_model_rate_align(long long n, long long tb_visible, long long first,
                                    long long last);

#ifdef __cplusplus
}
#endif

#endif /* MTSU_MODEL_REF_H */
