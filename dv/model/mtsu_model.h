/* ==========================================================================
 * mtsu_model.h : Melfi-TSU transaction-level reference model
 * ========================================================================== */

#ifndef MTSU_MODEL_H
#define MTSU_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* ==========================================================================
 * Constants
 * ========================================================================== */

#define MTSU_MODEL_PORTS       4
#define MTSU_MODEL_PHYS        4
#define MTSU_MODEL_SLOTS       5
#define MTSU_MODEL_PCS         20
#define MTSU_MODEL_LANE_MHZ    402.83203125
#define MTSU_MODEL_CORE_MHZ    575.0
#define MTSU_MODEL_CORE_NS     (1000.0 / MTSU_MODEL_CORE_MHZ)
#define MTSU_MODEL_AGG_CYCLES  0.368
#define MTSU_MODEL_AGG_NS      (MTSU_MODEL_AGG_CYCLES * MTSU_MODEL_CORE_NS)

/* stamp rules on the wire time (section 7.6 of the interface specification) */
#define MTSU_MODEL_AGE_WINDOW_NS 8192.0
#define MTSU_MODEL_HELD_CHANGES  4
#define MTSU_RULE_KEPT           0
#define MTSU_RULE_AFTER_EDGE     1
#define MTSU_RULE_TOO_OLD        2
#define MTSU_RULE_CHANGES        3

/* frame flags */
#define MTSU_FR_ERR            0x01
#define MTSU_FR_CANCEL         0x02
#define MTSU_FR_TRUNC          0x04
#define MTSU_FR_LOOSE          0x08
#define MTSU_FR_AFTER_TERM     0x10
#define MTSU_FR_MARKER_GAP     0x20
#define MTSU_FR_FCS            0x40
#define MTSU_FR_HIT            0x80

/* directed frame options */
#define MTSU_DIR_ERR_AFTER_START 0x01
#define MTSU_DIR_LOSS_AFTER_START 0x02
#define MTSU_DIR_ERR_MID       0x04
#define MTSU_DIR_LAST_LANE     0x08
#define MTSU_DIR_AFTER_MARKER  0x10
#define MTSU_DIR_TERM_EMPTY    0x20

/* ==========================================================================
 * Setup
 * ========================================================================== */

void   mtsu_model_init(int ports, int seed);
int    mtsu_model_pick(int lo, int hi);
void   mtsu_model_set_marker(int lane, int m012);
int    mtsu_model_marker(int lane);
void   mtsu_model_set_interval(int interval);
int    mtsu_model_interval(void);

/* Marker interval of every port's link from its next marker round that no
 * port has generated yet, which is returned. */
long long mtsu_model_change_interval(int interval);

/* marker schedule: whether a round is a marker round, the first marker
 * round at or after a round, and the marker rounds from round 0 to a round */
int       mtsu_model_marker_round(long long round);
long long mtsu_model_next_marker_round(long long round);
long long mtsu_model_markers_through(long long round);

/* transmit geometry of one port, fixed before the first lane word */
void   mtsu_model_set_ppm(int port, double ppm);
void   mtsu_model_set_skew(int port, int pcs_lane, int bits);
void   mtsu_model_random_skew(int port, int max_blocks);
void   mtsu_model_set_assign(int port, int pcs_lane, int phys, int slot);
void   mtsu_model_random_assign(int port);
void   mtsu_model_set_phase(int port, int phys, double phase_ns);
double mtsu_model_lane_period(int port);
double mtsu_model_lane_phase(int port, int phys);

/* Edge jitter in ps rms and frequency wander in ppm peak to peak over a
 * period in us, for every lane of every port. The setting outlives
 * mtsu_model_init. */
void   mtsu_model_set_clock_noise(double jitter_ps, double wander_ppm, double wander_us);

/* true time in ns of rising edge c of one physical lane */
double mtsu_model_lane_edge(int port, int phys, long long c);

double mtsu_model_skew_ns(int port);
double mtsu_model_round_time(int port, long long round);
double mtsu_model_next_marker_time(int port, int pcs_lane, double t_ns);
int    mtsu_model_earliest_phys(int port);
int    mtsu_model_deepest_lane(int port);
int    mtsu_model_lane_phys(int port, int pcs_lane);
double mtsu_model_lane_lead(int port, int pcs_lane);

/* ==========================================================================
 * Traffic
 * ========================================================================== */

void   mtsu_model_traffic(int port, int enable, int min_len, int max_len,
                          int min_gap, int max_gap);
void   mtsu_model_directed(int port, int len, int gap, int options);
void   mtsu_model_set_max_len(int port, int max_len);
void   mtsu_model_marker_error(int port, int pcs_lane, int bit);
void   mtsu_model_bit_error(int port, int phys, int count);
void   mtsu_model_data_bit_error(int port, int phys, int count);
void   mtsu_model_header_error(int port, int phys, int count);
void   mtsu_model_burst_error(int port, int phys, int bits);
void   mtsu_model_block_slip(int port, int pcs_lane, int blocks);
int    mtsu_model_earliest_lane(int port);
void   mtsu_model_lane_loss(int port, int phys, int blocks);
void   mtsu_model_loose_window(int port, double from_ns, double to_ns);
void   mtsu_model_loose_close(int port, double to_ns);

/* next word of one physical lane, in lane clock order */
long long mtsu_model_lane_word(int port, int phys, int *valid);

/* ==========================================================================
 * Control block mix
 * ========================================================================== */

/* blocks that the mix sends */
#define MTSU_CTRL_OFF          0
#define MTSU_CTRL_ACCEPTED     1
#define MTSU_CTRL_UNDECODED    2
#define MTSU_CTRL_ALL          3

/* kinds of control block, the terminates by their byte count from
 * MTSU_CTRL_TERM on */
#define MTSU_CTRL_IDLE         0
#define MTSU_CTRL_ERROR        1
#define MTSU_CTRL_LOCAL_FAULT  2
#define MTSU_CTRL_REMOTE_FAULT 3
#define MTSU_CTRL_START        4
#define MTSU_CTRL_TERM         5
#define MTSU_CTRL_TYPE_2D      13
#define MTSU_CTRL_TYPE_33      14
#define MTSU_CTRL_TYPE_55      15
#define MTSU_CTRL_TYPE_66      16
#define MTSU_CTRL_KINDS        17

/* predicted counts of mtsu_model_control_count */
#define MTSU_CTRL_ERROR_BLOCKS 0
#define MTSU_CTRL_ERROR_WORDS  1
#define MTSU_CTRL_CANCELLED    2
#define MTSU_CTRL_ENDED_ERR    3
#define MTSU_CTRL_CUT          4
#define MTSU_CTRL_COUNTS       5

/* From its next frame on, the generator of one port fills gaps with the
 * mode's blocks (stray terminates among the accepted ones) and ends half
 * of its frames with one of them in place of a data block. The frame in
 * progress and its gap finish as planned when the mix is turned off. */
void   mtsu_model_control_mix(int port, int mode);
int    mtsu_model_control_count(int port, int what);

/* blocks of a kind sent at position 0 to 3 of their four-block word, as
 * the first control block of the word or at all */
int    mtsu_model_control_seen(int port, int kind, int position, int first);

/* blocks of a kind sent outside frames */
int    mtsu_model_control_outside(int port, int kind);

/* kind x 8 + position x 2 + first of the block that ended a frame of the
 * mix, or -1 */
int    mtsu_model_frame_end_kind(int port, int index);

/* ==========================================================================
 * Frames
 * ========================================================================== */

int    mtsu_model_frame_count(int port);
int    mtsu_model_frame_len(int port, int index);
int    mtsu_model_frame_flags(int port, int index);
long long mtsu_model_frame_qword(int port, int index, int qword);
double mtsu_model_frame_wire(int port, int index);
int    mtsu_model_frame_lane(int port, int index);
long long mtsu_model_frame_round(int port, int index);
void   mtsu_model_frame_release(int port, int index);
long long mtsu_model_round_now(int port);
double mtsu_model_lane_time(int port, int phys);

/* ==========================================================================
 * Time of day
 * ========================================================================== */

void   mtsu_model_tod_anchor(double t_ns, long long sec, int ns, int frac,
                             int epoch);
void   mtsu_model_tod_step(int epoch, int neg, long long sec, int ns);
void   mtsu_model_set_rate(double t_ns, long long rate);
void   mtsu_model_set_port_offsets(int port, int epoch, int latency,
                                   int asym);
double mtsu_model_tod_error(double t_ns, long long sec, int ns, int frac,
                            int epoch);
double mtsu_model_stamp_error(int port, int index, long long sec, int ns,
                              int frac, int epoch);
double mtsu_model_expected_ns(int port, int index, int epoch);
double mtsu_model_rate_ns(void);
double mtsu_model_pps_rest(double t_ns, int epoch, int period, int offset);
int    mtsu_model_pps_code(double t_ns, int epoch, int period, int step);
double mtsu_model_tod_at(double t_ns, int epoch);

/* Time base advance in ns from instant t0_ns to t1_ns, with each edge
 * interval at its own applied rate */
double mtsu_model_tb_span(double t0_ns, double t1_ns);

/* applied rate R(n) in ns per core cycle, for the interval from edge n */
double mtsu_model_rate_at_edge(long long n);

/* changes of the applied rate at an edge b <= edge with wire_ns before
 * edge b, and the status rule that the wire time meets at that edge */
int    mtsu_model_changes_after(double wire_ns, long long edge);
int    mtsu_model_stamp_rule(double wire_ns, long long edge);

/* ==========================================================================
 * PPS output
 * ========================================================================== */

/* registers of mtsu_pps_model_write */
#define MTSU_PPS_PERIOD        0
#define MTSU_PPS_WIDTH         1
#define MTSU_PPS_DELAY         2

void      mtsu_pps_model_start(long long release_edge, long long rate);
long long mtsu_pps_model_anchor(long long n, long long tb_visible);
void      mtsu_pps_model_write(int reg, long long edge, long long value);
void      mtsu_pps_model_step(long long edge, int neg, long long sec, long long ns);
void      mtsu_pps_model_run(long long n);
int       mtsu_pps_model_events(void);
void      mtsu_pps_model_event(int i, long long *edge, int *level, int *code);
long long mtsu_pps_model_tod(long long n);
long long mtsu_pps_model_period(void);
int       mtsu_pps_model_ambiguous(void);
long long mtsu_pps_model_peek_tod(long long n);
long long mtsu_pps_model_peek_reach(long long from, long long tick_ns);
long long mtsu_pps_model_peek_rise(long long from, long long limit);

#ifdef __cplusplus
}
#endif

#endif /* MTSU_MODEL_H */
