// ============================================================================
// mtsu_servo.sv : PI servo for the time-of-day rate and steps
// ============================================================================

module mtsu_servo
  import mtsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input servo_cfg_t              cfg,
    input logic       [RATE_W-1:0] nominal,
    input logic       [      31:0] rate_limit,
    input logic       [  NS_W-1:0] period,
    input tod_t                    tod,

    input  logic        pps_smp_valid,
    input  ref_sample_t pps_smp,
    output logic        pps_smp_ready,

    input  logic        mbx_smp_valid,
    input  ref_sample_t mbx_smp,
    output logic        mbx_smp_ready,

    input  logic  sw_step,
    output logic  step_req,
    output step_t step,
    input  logic  step_ack,

    output logic        [RATE_W-1:0] rate,
    output servo_stat_t              stat,
    output servo_evt_t               evt
);

  // ==========================================================================
  // Formats
  // ==========================================================================

  // Every intermediate value fits 66 bits: the shifted products reach 65
  // bits with sign, and the time-base differences 66.
  localparam int ACC_W = 66;
  localparam int SEG_W = 22;
  localparam int MAG_W = SOFS_W;
  localparam int MUL_W = 32;
  localparam int HIGH_W = MAG_W + 3;
  localparam int PROD_SHIFT = 16;
  localparam int SPAN_W = 49;
  localparam int LIMIT_W = 32;
  localparam int STEP_MAG_W = 32;
  localparam int RUN_CMP_W = RUN_W + 1;

  // cycle of an adder operation in which the sum is valid
  localparam int OP_LAST = 4;
  localparam int PHASE_W = 3;

  // A step lands on the 59th edge after the one that issues it, and a
  // landing is dropped at the second toggle of time-base bit 45 of the
  // nanoseconds after it, before the sign compare can wrap.
  localparam int LANDING_EDGES = 59;
  localparam int LANDING_W = 6;
  localparam int AGE_BIT = TB_FRAC_W + 45;

  localparam logic [ACC_W-1:0] HALF_NS = ACC_W'(1) << (TB_FRAC_W - 1);
  localparam logic [ACC_W-1:0] ONE_SEC = ACC_W'(64'd1_000_000_000);
  localparam logic [ACC_W-1:0] TWO_SEC = ACC_W'(64'd2_000_000_000);

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_SETUP,
    ST_STALE,
    ST_GATE,
    ST_GRID,
    ST_THRESH,
    ST_RUN_CLAMP,
    ST_SLOPE_DIFF,
    ST_SLOPE_MUL,
    ST_SLOPE_RES,
    ST_SLOPE_F,
    ST_SLOPE_CLAMP,
    ST_STEP_ROUND,
    ST_STEP_SPLIT,
    ST_OUT_PRED,
    ST_OUT_RUN,
    ST_P_MUL,
    ST_P_RES,
    ST_I_MUL,
    ST_I_RES,
    ST_PI_F,
    ST_PI_F_CLAMP,
    ST_PI_ADJ,
    ST_PI_ADJ_CLAMP,
    ST_FINISH,
    ST_WAIT
  } seq_state_e;

  localparam int ST_COUNT = int'(ST_WAIT) + 1;

  function automatic logic [ACC_W-1:0] sext_ofs(input logic [SOFS_W-1:0] value);
    return ACC_W'(signed'(value));
  endfunction

  function automatic logic [ACC_W-1:0] sext_span(input logic [SPAN_W-1:0] value);
    return ACC_W'(signed'(value));
  endfunction

  // ==========================================================================
  // Settings
  // ==========================================================================

  seq_state_e                seq_q;
  logic       [ PHASE_W-1:0] phase_q;
  seq_state_e                seq_d;
  logic       [ PHASE_W-1:0] phase_d;
  logic                      op_state_q;
  logic                      mul_state_q;
  logic                      op_load_q;
  logic                      op_done_q;
  logic                      mul_start_q;
  logic       [ST_COUNT-1:0] seq_hot_q;
  servo_cfg_t                cfg_q;
  logic       [ LIMIT_W-1:0] limit_q;
  logic       [  SPAN_W-1:0] interval_tb_q;
  logic       [  SPAN_W-1:0] tolerance_q;
  logic       [  SPAN_W-1:0] restart_tol_q;
  logic       [   ADJ_W-1:0] neg_limit_q;
  logic                      restart_q;

  logic                      en_in_q;
  logic                      settle;
  logic                      take_used;
  logic                      enable_rise;
  logic                      enable_fall;
  logic                      src_change;
  logic       [  SOFS_W-1:0] ofs_q;
  logic       [    TB_W-1:0] smp_tb_q;

  mtsu_servo_intake u_intake (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .rate_limit     (rate_limit),
      .period         (period),
      .pps_smp_valid  (pps_smp_valid),
      .pps_smp        (pps_smp),
      .pps_smp_ready  (pps_smp_ready),
      .mbx_smp_valid  (mbx_smp_valid),
      .mbx_smp        (mbx_smp),
      .mbx_smp_ready  (mbx_smp_ready),
      .idle           (seq_q == ST_IDLE),
      .step_wait      (seq_q == ST_WAIT),
      .restart_pending(restart_q),
      .cfg_q          (cfg_q),
      .limit_q        (limit_q),
      .interval_tb_q  (interval_tb_q),
      .tolerance_q    (tolerance_q),
      .restart_tol_q  (restart_tol_q),
      .neg_limit_q    (neg_limit_q),
      .en_in_q        (en_in_q),
      .settle         (settle),
      .take_used      (take_used),
      .enable_rise    (enable_rise),
      .enable_fall    (enable_fall),
      .src_change     (src_change),
      .offset_q       (ofs_q),
      .tb_q           (smp_tb_q)
  );

  // ==========================================================================
  // Sample and loop state
  // ==========================================================================

  logic         [      TB_W-1:0] gate_q;
  logic                          first_q;
  logic         [    SOFS_W-1:0] first_ofs_q;
  logic         [    SOFS_W-1:0] pred_q;
  logic                          pred_valid_q;
  logic         [    SOFS_W-1:0] reject_ofs_q;
  logic         [     RUN_W-1:0] step_run_q;
  logic         [     RUN_W-1:0] outlier_run_q;
  logic         [     RUN_W-1:0] new_outlier_run_q;
  servo_state_e                  state_q;
  logic         [     ADJ_W-1:0] freq_q;
  logic         [     ADJ_W-1:0] adj_q;
  logic         [    SOFS_W-1:0] stat_ofs_q;

  logic                          flight_q;
  logic         [ LANDING_W-1:0] flight_count_q;
  logic         [      TB_W-1:0] landing_q;
  logic                          landing_valid_q;
  logic                          age_bit_q;
  logic                          aged_q;
  logic                          take_flight_q;
  logic                          take_landed_q;

  logic                          finish;
  logic                          stale;
  logic                          step_cancel;
  logic                          hold_restart;
  logic                          hold_expired;
  logic                          hold_enter;
  logic                          restart_now;
  logic                          op_state;
  logic                          mul_state;

  // ==========================================================================
  // Datapath registers
  // ==========================================================================

  logic                          grid_restart_q;
  logic         [     ACC_W-1:0] neg_ofs_q;
  logic         [     ACC_W-1:0] prop_q;
  logic         [     ADJ_W-1:0] clamp_in_q;
  logic         [     ADJ_W-1:0] freq_new_q;
  logic         [     ADJ_W-1:0] adj_new_q;
  logic         [     MAG_W-1:0] mcand_q;
  logic                          prod_neg_q;
  logic         [STEP_MAG_W-1:0] step_mag_q;
  upd_kind_e                     kind_q;
  step_t                         step_q;
  logic                          step_req_q;
  servo_evt_t                    evt_q;

  // ==========================================================================
  // Shared adders
  // ==========================================================================

  logic                          op_load;
  logic         [     ACC_W-1:0] x_a;
  logic         [     ACC_W-1:0] x_b;
  logic         [     ACC_W-1:0] x_c;
  logic                          x_cin_low;
  logic                          x_cin_high;
  logic         [     ACC_W-1:0] y_a;
  logic         [     ACC_W-1:0] y_b;
  logic         [     ACC_W-1:0] y_c;
  logic                          y_cin_low;
  logic                          y_cin_high;
  logic         [     ACC_W-1:0] x_sum;
  logic         [     ACC_W-1:0] y_sum;

  mtsu_servo_add #(
      .WIDTH(ACC_W),
      .SEG_W(SEG_W)
  ) u_add_x (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (op_load),
      .a       (x_a),
      .b       (x_b),
      .c       (x_c),
      .cin_low (x_cin_low),
      .cin_high(x_cin_high),
      .sum     (x_sum)
  );

  mtsu_servo_add #(
      .WIDTH(ACC_W),
      .SEG_W(SEG_W)
  ) u_add_y (
      .clk     (clk),
      .rst_n   (rst_n),
      .load    (op_load),
      .a       (y_a),
      .b       (y_b),
      .c       (y_c),
      .cin_low (y_cin_low),
      .cin_high(y_cin_high),
      .sum     (y_sum)
  );

  // ==========================================================================
  // Multiplier
  // ==========================================================================

  logic              mul_start;
  logic [ MUL_W-1:0] mul_mplier;
  logic              mul_busy;
  logic              mul_done;
  logic [HIGH_W-1:0] mul_high_sum;
  logic [HIGH_W-1:0] mul_high_carry;
  logic [ MUL_W-1:0] mul_low;

  mtsu_servo_mul #(
      .MCAND_W (MAG_W),
      .MPLIER_W(MUL_W)
  ) u_mul (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (mul_start),
      .mcand     (mcand_q),
      .mplier    (mul_mplier),
      .busy      (mul_busy),
      .done      (mul_done),
      .high_sum  (mul_high_sum),
      .high_carry(mul_high_carry),
      .low       (mul_low)
  );

  always_comb begin
    case (1'b1)
      seq_hot_q[ST_SLOPE_MUL]: mul_mplier = cfg_q.slope_gain;
      seq_hot_q[ST_P_MUL]:     mul_mplier = cfg_q.kp;
      default:                 mul_mplier = cfg_q.ki;
    endcase
  end

  assign mul_start = mul_start_q;

  // ==========================================================================
  // Operands
  // ==========================================================================

  logic [ACC_W-1:0] ofs_ext;
  logic [ACC_W-1:0] abs_ofs;
  logic [ACC_W-1:0] first_ext;
  logic [ACC_W-1:0] thresh_ext;
  logic [ACC_W-1:0] outlier_ext;
  logic [ACC_W-1:0] limit_ext;
  logic [ACC_W-1:0] prod_high;
  logic [ACC_W-1:0] prod_carry;
  logic             prod_sticky;

  assign ofs_ext = sext_ofs(ofs_q);
  assign abs_ofs = ofs_q[SOFS_W-1] ? neg_ofs_q : ofs_ext;
  assign first_ext = (step_run_q == '0) ? ofs_ext : sext_ofs(first_ofs_q);
  assign thresh_ext = ACC_W'({cfg_q.step_thresh, TB_FRAC_W'(0)});
  assign outlier_ext = ACC_W'({cfg_q.outlier_thresh, TB_FRAC_W'(0)});
  assign limit_ext = ACC_W'(limit_q);

  // The top bit of the carry-save upper part is dropped, because the
  // shifted product fits 65 bits and the adders work modulo 2^66.
  assign prod_high = {mul_high_sum[ACC_W-PROD_SHIFT-1:0], mul_low[MUL_W-1:PROD_SHIFT]};
  assign prod_carry = {mul_high_carry[ACC_W-PROD_SHIFT-1:0], PROD_SHIFT'(0)};
  assign prod_sticky = mul_low[PROD_SHIFT-1:0] != '0;

  assign op_state = op_state_q;
  assign mul_state = mul_state_q;
  assign op_load = op_load_q;

  always_comb begin
    x_a        = '0;
    x_b        = '0;
    x_c        = '0;
    x_cin_low  = 1'b0;
    x_cin_high = 1'b0;
    y_a        = '0;
    y_b        = '0;
    y_c        = '0;
    y_cin_low  = 1'b0;
    y_cin_high = 1'b0;

    // The state is one-hot, so every selected operand is ORed in. A
    // priority chain over all states in front of the adder inputs missed
    // the cycle.

    // time base less the landing of the last step
    if (seq_hot_q[ST_STALE]) begin
      x_a |= ACC_W'(smp_tb_q);
      x_b |= ~ACC_W'(landing_q);
      x_cin_low |= 1'b1;
    end

    // time base less the next boundary plus the tolerance (x), and the
    // same for the boundary after it (y)
    if (seq_hot_q[ST_GATE]) begin
      x_a |= ACC_W'(smp_tb_q);
      x_b |= ACC_W'(tolerance_q);
      x_c |= ~ACC_W'(gate_q);
      x_cin_high |= 1'b1;
      y_a |= ACC_W'(smp_tb_q);
      y_b |= sext_span(restart_tol_q);
      y_c |= ~ACC_W'(gate_q);
      y_cin_high |= 1'b1;
    end

    // boundary after this sample (x), and the negated offset (y)
    if (seq_hot_q[ST_GRID]) begin
      x_a |= grid_restart_q ? ACC_W'(smp_tb_q) : ACC_W'(gate_q);
      x_b |= ACC_W'(interval_tb_q);
      y_a |= ~ofs_ext;
      y_cin_low |= 1'b1;
    end

    // offset above the threshold (x) or below its negation (y), minus one
    if (seq_hot_q[ST_THRESH]) begin
      x_a |= ofs_ext;
      x_b |= ~thresh_ext;
      y_a |= neg_ofs_q;
      y_b |= ~thresh_ext;
    end

    // frequency term clamped, with P at zero
    if (seq_hot_q[ST_RUN_CLAMP]) begin
      x_a |= sext_ofs(freq_q);
      x_b |= ~limit_ext;
      y_a |= ~sext_ofs(freq_q);
      y_b |= ~limit_ext;
      y_cin_low |= 1'b1;
    end

    // offset less the first offset of the run, both ways
    if (seq_hot_q[ST_SLOPE_DIFF]) begin
      x_a |= ofs_ext;
      x_b |= ~first_ext;
      x_cin_low |= 1'b1;
      y_a |= first_ext;
      y_b |= ~ofs_ext;
      y_cin_low |= 1'b1;
    end

    // floor of the signed product over 2^16
    if (seq_hot_q[ST_SLOPE_RES] || seq_hot_q[ST_P_RES] || seq_hot_q[ST_I_RES]) begin
      x_a |= prod_high ^ {ACC_W{prod_neg_q}};
      x_b |= prod_carry ^ {ACC_W{prod_neg_q}};
      x_cin_low |= prod_neg_q;
      x_cin_high |= prod_neg_q && !prod_sticky;
    end

    // frequency term less the slope
    if (seq_hot_q[ST_SLOPE_F]) begin
      x_a |= sext_ofs(freq_q);
      x_b |= ~x_sum;
      x_cin_low |= 1'b1;
    end

    // clamp of the last sum
    if (seq_hot_q[ST_SLOPE_CLAMP] || seq_hot_q[ST_PI_F_CLAMP] || seq_hot_q[ST_PI_ADJ_CLAMP]) begin
      x_a |= x_sum;
      x_b |= ~limit_ext;
      y_a |= ~x_sum;
      y_b |= ~limit_ext;
      y_cin_low |= 1'b1;
    end

    // magnitude rounded to whole nanoseconds, ties away from zero
    if (seq_hot_q[ST_STEP_ROUND]) begin
      x_a |= abs_ofs;
      x_b |= HALF_NS;
    end

    // seconds and nanoseconds of the step
    if (seq_hot_q[ST_STEP_SPLIT]) begin
      x_a |= ACC_W'(step_mag_q);
      x_b |= ~TWO_SEC;
      x_cin_low |= 1'b1;
      y_a |= ACC_W'(step_mag_q);
      y_b |= ~ONE_SEC;
      y_cin_low |= 1'b1;
    end

    // distance from the prediction beyond the threshold, both ways
    if (seq_hot_q[ST_OUT_PRED]) begin
      x_a |= ofs_ext;
      x_b |= ~sext_ofs(pred_q);
      x_c |= ~outlier_ext;
      x_cin_low |= 1'b1;
      y_a |= sext_ofs(pred_q);
      y_b |= ~ofs_ext;
      y_c |= ~outlier_ext;
      y_cin_low |= 1'b1;
    end

    // distance from the last rejected sample beyond the threshold
    if (seq_hot_q[ST_OUT_RUN]) begin
      x_a |= ofs_ext;
      x_b |= ~sext_ofs(reject_ofs_q);
      x_c |= ~outlier_ext;
      x_cin_low |= 1'b1;
      y_a |= sext_ofs(reject_ofs_q);
      y_b |= ~ofs_ext;
      y_c |= ~outlier_ext;
      y_cin_low |= 1'b1;
    end

    // new frequency term before its clamp
    if (seq_hot_q[ST_PI_F]) begin
      x_a |= sext_ofs(freq_q);
      x_b |= x_sum;
    end

    // adjustment before its clamp
    if (seq_hot_q[ST_PI_ADJ]) begin
      x_a |= sext_ofs(freq_new_q);
      x_b |= prop_q;
    end
  end

  // ==========================================================================
  // Results
  // ==========================================================================

  logic                 x_neg;
  logic                 y_neg;
  logic                 grid_open;
  logic                 grid_past;
  logic                 op_done;
  logic                 big;
  logic                 outlier;
  logic                 outlier_check;
  logic                 run_last;
  logic [RUN_CMP_W-1:0] next_step_run;
  logic [    RUN_W-1:0] next_outlier_run;
  logic                 run_next_full;
  logic                 run_one_full;
  logic                 run_full;
  logic                 reject_done;
  logic [    ADJ_W-1:0] clamped;

  assign x_neg = x_sum[ACC_W-1];
  assign y_neg = y_sum[ACC_W-1];
  assign op_done = op_done_q;

  // The boundary comparisons take the sign of the time-base difference
  // modulo 2^64, so a wrap of the time base between samples does no harm.
  assign grid_open = !x_sum[TB_W-1];
  assign grid_past = !y_sum[TB_W-1];

  // a sample taken before the landing, or measured before it
  assign stale = take_flight_q || (take_landed_q && x_sum[TB_W-1]);

  assign big = !x_neg || !y_neg;
  assign outlier = !x_neg || !y_neg;
  assign outlier_check = (cfg_q.outlier_thresh != '0) && pred_valid_q;
  assign next_step_run = RUN_CMP_W'(step_run_q) + 1'b1;
  assign run_last = next_step_run >= RUN_CMP_W'(cfg_q.step_count);

  // a rejected sample that disagrees with the previous one opens a new run
  assign next_outlier_run = (seq_hot_q[ST_OUT_RUN] && !outlier) ? outlier_run_q + 1'b1 : RUN_W'(1);

  // the next run length against OUTLIER_COUNT, both compares ahead of the select
  assign run_next_full = RUN_CMP_W'(outlier_run_q) + 1'b1 >= RUN_CMP_W'(cfg_q.outlier_count);
  assign run_one_full = RUN_CMP_W'(1) >= RUN_CMP_W'(cfg_q.outlier_count);
  assign run_full = (seq_hot_q[ST_OUT_RUN] && !outlier) ? run_next_full : run_one_full;

  assign reject_done = op_done && (seq_hot_q[ST_OUT_RUN] ||
      (seq_hot_q[ST_OUT_PRED] && outlier && outlier_run_q == '0)) && !run_full;

  // x is the value less the limit less one, y its negation less the limit less one
  assign clamped = !x_neg ? ADJ_W'(limit_q) : !y_neg ? neg_limit_q : clamp_in_q;

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  // The operation enables, the multiplier start and a one-hot copy of the
  // state are registered from the next state and phase. Decodes of the
  // state in front of their wide loads missed the cycle.
  function automatic logic is_op_state(input seq_state_e state);
    return state inside {ST_STALE, ST_GATE, ST_GRID, ST_THRESH, ST_RUN_CLAMP, ST_SLOPE_DIFF,
        ST_SLOPE_RES, ST_SLOPE_F, ST_SLOPE_CLAMP, ST_STEP_ROUND, ST_STEP_SPLIT, ST_OUT_PRED,
        ST_OUT_RUN, ST_P_RES, ST_I_RES, ST_PI_F, ST_PI_F_CLAMP, ST_PI_ADJ, ST_PI_ADJ_CLAMP};
  endfunction

  function automatic logic is_mul_state(input seq_state_e state);
    return state inside {ST_SLOPE_MUL, ST_P_MUL, ST_I_MUL};
  endfunction

  // next state
  always_comb begin
    seq_d   = seq_q;
    phase_d = phase_q;

    if ((op_state && !op_done) || (mul_state && phase_q == '0)) begin
      phase_d = phase_q + 1'b1;
    end

    case (seq_q)
      ST_IDLE: begin
        if (take_used) begin
          seq_d   = ST_SETUP;
          phase_d = '0;
        end
      end

      ST_SETUP: begin
        seq_d   = ST_STALE;
        phase_d = '0;
      end

      ST_STALE: begin
        if (op_done) begin
          phase_d = '0;
          seq_d   = stale ? ST_IDLE : ST_GATE;
        end
      end

      ST_GATE: begin
        if (op_done) begin
          phase_d = '0;
          seq_d   = (first_q || grid_open) ? ST_GRID : ST_IDLE;
        end
      end

      ST_GRID: begin
        if (op_done) begin
          phase_d = '0;
          seq_d   = ST_THRESH;
        end
      end

      ST_THRESH: begin
        if (op_done) begin
          phase_d = '0;
          if (big) begin
            seq_d = run_last ? ST_SLOPE_DIFF : ST_RUN_CLAMP;
          end else begin
            seq_d = outlier_check ? ST_OUT_PRED : ST_P_MUL;
          end
        end
      end

      ST_RUN_CLAMP, ST_STEP_SPLIT, ST_PI_ADJ_CLAMP: begin
        if (op_done) begin
          seq_d   = ST_FINISH;
          phase_d = '0;
        end
      end

      ST_SLOPE_DIFF: begin
        if (op_done) begin
          seq_d   = ST_SLOPE_MUL;
          phase_d = '0;
        end
      end

      ST_SLOPE_MUL, ST_P_MUL, ST_I_MUL: begin
        if (mul_done) begin
          phase_d = '0;
          unique case (seq_q)
            ST_SLOPE_MUL: seq_d = ST_SLOPE_RES;
            ST_P_MUL:     seq_d = ST_P_RES;
            default:      seq_d = ST_I_RES;
          endcase
        end
      end

      ST_SLOPE_RES: begin
        if (op_done) begin
          seq_d   = ST_SLOPE_F;
          phase_d = '0;
        end
      end

      ST_SLOPE_F: begin
        if (op_done) begin
          seq_d   = ST_SLOPE_CLAMP;
          phase_d = '0;
        end
      end

      ST_SLOPE_CLAMP: begin
        if (op_done) begin
          seq_d   = ST_STEP_ROUND;
          phase_d = '0;
        end
      end

      ST_STEP_ROUND: begin
        if (op_done) begin
          seq_d   = ST_STEP_SPLIT;
          phase_d = '0;
        end
      end

      ST_OUT_PRED, ST_OUT_RUN: begin
        if (op_done) begin
          phase_d = '0;
          if (seq_q == ST_OUT_PRED && !outlier) begin
            seq_d = ST_P_MUL;
          end else if (seq_q == ST_OUT_PRED && outlier_run_q != '0) begin
            seq_d = ST_OUT_RUN;
          end else if (run_full) begin
            seq_d = ST_P_MUL;
          end else begin
            seq_d = ST_FINISH;
          end
        end
      end

      ST_P_RES: begin
        if (op_done) begin
          seq_d   = ST_I_MUL;
          phase_d = '0;
        end
      end

      ST_I_RES: begin
        if (op_done) begin
          seq_d   = ST_PI_F;
          phase_d = '0;
        end
      end

      ST_PI_F: begin
        if (op_done) begin
          seq_d   = ST_PI_F_CLAMP;
          phase_d = '0;
        end
      end

      ST_PI_F_CLAMP: begin
        if (op_done) begin
          seq_d   = ST_PI_ADJ;
          phase_d = '0;
        end
      end

      ST_PI_ADJ: begin
        if (op_done) begin
          seq_d   = ST_PI_ADJ_CLAMP;
          phase_d = '0;
        end
      end

      ST_FINISH: begin
        seq_d = (kind_q == UPD_STEP && !step_cancel) ? ST_WAIT : ST_IDLE;
      end

      ST_WAIT: begin
        if (!step_req_q) begin
          seq_d = ST_IDLE;
        end
      end

      default: seq_d = ST_IDLE;
    endcase

    // a disable ends the step wait
    if (enable_fall) begin
      seq_d = ST_IDLE;
    end
  end

  // state, phase and registered enables
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q       <= ST_IDLE;
      phase_q     <= '0;
      op_state_q  <= 1'b0;
      mul_state_q <= 1'b0;
      op_load_q   <= 1'b0;
      op_done_q   <= 1'b0;
      mul_start_q <= 1'b0;
      seq_hot_q   <= ST_COUNT'(1);
    end else begin
      seq_q       <= seq_d;
      phase_q     <= phase_d;
      op_state_q  <= is_op_state(seq_d);
      mul_state_q <= is_mul_state(seq_d);
      op_load_q   <= is_op_state(seq_d) && (phase_d == '0);
      op_done_q   <= is_op_state(seq_d) && (phase_d == PHASE_W'(OP_LAST));
      mul_start_q <= is_mul_state(seq_d) && (phase_d == '0);
      seq_hot_q   <= ST_COUNT'(1) << seq_d;
    end
  end

  // datapath registers of each step
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_restart_q    <= 1'b0;
      neg_ofs_q         <= '0;
      prop_q            <= '0;
      clamp_in_q        <= '0;
      freq_new_q        <= '0;
      adj_new_q         <= '0;
      mcand_q           <= '0;
      prod_neg_q        <= 1'b0;
      step_mag_q        <= '0;
      kind_q            <= UPD_PI;
      new_outlier_run_q <= '0;
    end else begin
      // the clamp input is the sum of the operation before the clamp
      if (op_load) begin
        clamp_in_q <= seq_hot_q[ST_RUN_CLAMP] ? freq_q : x_sum[ADJ_W-1:0];
      end

      if (op_done && seq_hot_q[ST_GATE]) begin
        grid_restart_q <= first_q || grid_past;
      end

      if (op_done && seq_hot_q[ST_GRID]) begin
        neg_ofs_q <= y_sum;
      end

      // magnitude and sign of -O for both products of a PI update
      if (op_done && seq_hot_q[ST_THRESH]) begin
        mcand_q    <= abs_ofs[MAG_W-1:0];
        prod_neg_q <= !ofs_q[SOFS_W-1];
      end

      if (op_done && seq_hot_q[ST_SLOPE_DIFF]) begin
        mcand_q    <= x_neg ? y_sum[MAG_W-1:0] : x_sum[MAG_W-1:0];
        prod_neg_q <= x_neg;
      end

      if (op_done && seq_hot_q[ST_STEP_ROUND]) begin
        step_mag_q <= x_sum[TB_FRAC_W+:STEP_MAG_W];
      end

      if (op_done && seq_hot_q[ST_P_RES]) begin
        prop_q <= x_sum;
      end

      // update results
      if (op_done && seq_hot_q[ST_RUN_CLAMP]) begin
        freq_new_q <= freq_q;
        adj_new_q  <= clamped;
        kind_q     <= UPD_STEP_COUNT;
      end

      if (op_done && seq_hot_q[ST_SLOPE_CLAMP]) begin
        freq_new_q <= clamped;
        adj_new_q  <= clamped;
        kind_q     <= UPD_STEP;
      end

      // A rejection leaves F and the adjustment alone at the commit, so
      // the outlier compare stays off the enables of the result registers.
      if (reject_done) begin
        new_outlier_run_q <= next_outlier_run;
        kind_q            <= UPD_REJECT;
      end

      if (op_done && seq_hot_q[ST_PI_F_CLAMP]) begin
        freq_new_q <= clamped;
      end

      if (op_done && seq_hot_q[ST_PI_ADJ_CLAMP]) begin
        adj_new_q <= clamped;
        kind_q    <= UPD_PI;
      end
    end
  end

  // ==========================================================================
  // Step landing
  // ==========================================================================

  // Both kinds of step are seen in the cycle after their issue edge w, and
  // the time base 59 cycles later is E(w + 59), the first of the new epoch.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q        <= 1'b0;
      flight_count_q  <= '0;
      landing_q       <= '0;
      landing_valid_q <= 1'b0;
      age_bit_q       <= 1'b0;
      aged_q          <= 1'b0;
    end else begin
      age_bit_q <= tod.tb[AGE_BIT];

      if (sw_step || step_ack) begin
        flight_q       <= 1'b1;
        flight_count_q <= LANDING_W'(LANDING_EDGES - 1);
      end else if (flight_q && flight_count_q == '0) begin
        flight_q        <= 1'b0;
        landing_q       <= tod.tb;
        landing_valid_q <= 1'b1;
        aged_q          <= 1'b0;
      end else if (flight_q) begin
        flight_count_q <= flight_count_q - 1'b1;
      end else if (landing_valid_q && tod.tb[AGE_BIT] != age_bit_q) begin
        aged_q          <= 1'b1;
        landing_valid_q <= !aged_q;
      end
    end
  end

  // flight and landing as they stand when the sample is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_flight_q <= 1'b0;
      take_landed_q <= 1'b0;
    end else if (take_used) begin
      take_flight_q <= flight_q;
      take_landed_q <= landing_valid_q;
    end
  end

  // ==========================================================================
  // Loop state
  // ==========================================================================

  assign finish = seq_q == ST_FINISH;

  // a software step during the update cancels the step that it decides
  assign step_cancel = restart_q || sw_step || !en_in_q;

  // The restart waits while a sample taken before the software step starts
  // its update, so that restart_q cancels any step the update decides.
  assign restart_now = (seq_q == ST_IDLE) && cfg_q.en && restart_q && !take_used;

  assign hold_enter = settle && (seq_q == ST_IDLE) && cfg_q.en && en_in_q && !src_change &&
      hold_expired && (state_q == SRV_TRACK || state_q == SRV_STEP_RUN);

  assign hold_restart = take_used || enable_rise || src_change;

  mtsu_servo_hold u_hold (
      .clk     (clk),
      .rst_n   (rst_n),
      .tb      (tod.tb),
      .restart (hold_restart),
      .holdover(cfg_q.holdover),
      .expired (hold_expired)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q       <= SRV_OFF;
      first_q       <= 1'b1;
      gate_q        <= '0;
      first_ofs_q   <= '0;
      pred_q        <= '0;
      pred_valid_q  <= 1'b0;
      reject_ofs_q  <= '0;
      step_run_q    <= '0;
      outlier_run_q <= '0;
      freq_q        <= '0;
      adj_q         <= '0;
      stat_ofs_q    <= '0;
      step_q        <= '0;
      step_req_q    <= 1'b0;
      restart_q     <= 1'b0;
      evt_q         <= '{kind: UPD_PI, default: '0};
    end else begin
      evt_q.update     <= 1'b0;
      evt_q.outlier    <= 1'b0;
      evt_q.step       <= 1'b0;
      evt_q.hold_enter <= 1'b0;
      evt_q.hold_leave <= 1'b0;
      evt_q.stale      <= seq_hot_q[ST_STALE] && op_done && stale;

      if (sw_step) begin
        restart_q <= 1'b1;
      end

      // grid boundary of a used sample
      if (seq_q == ST_GRID && op_done) begin
        gate_q <= x_sum[TB_W-1:0];
      end

      // commit of an update
      if (finish) begin
        first_q    <= 1'b0;
        stat_ofs_q <= ofs_q;
        if (kind_q != UPD_REJECT) begin
          freq_q <= freq_new_q;
          adj_q  <= adj_new_q;
        end
        evt_q.update     <= 1'b1;
        evt_q.kind       <= kind_q;
        evt_q.hold_leave <= state_q == SRV_HOLDOVER;

        unique case (kind_q)
          UPD_STEP_COUNT: begin
            if (step_run_q == '0) begin
              first_ofs_q <= ofs_q;
            end
            step_run_q    <= next_step_run[RUN_W-1:0];
            outlier_run_q <= '0;
            state_q       <= SRV_STEP_RUN;
          end

          UPD_STEP: begin
            step_run_q    <= '0;
            outlier_run_q <= '0;
            pred_q        <= '0;
            pred_valid_q  <= 1'b1;
            step_req_q    <= !step_cancel;
            state_q       <= step_cancel ? SRV_TRACK : SRV_STEP_RUN;
            step_q.neg    <= !ofs_q[SOFS_W-1];
            if (!x_neg) begin
              step_q.sec <= SEC_W'(2);
              step_q.ns  <= x_sum[NS_W-1:0];
            end else if (!y_neg) begin
              step_q.sec <= SEC_W'(1);
              step_q.ns  <= y_sum[NS_W-1:0];
            end else begin
              step_q.sec <= '0;
              step_q.ns  <= step_mag_q[NS_W-1:0];
            end
          end

          UPD_REJECT: begin
            step_run_q    <= '0;
            outlier_run_q <= new_outlier_run_q;
            reject_ofs_q  <= ofs_q;
            evt_q.outlier <= 1'b1;
            state_q       <= SRV_TRACK;
          end

          default: begin
            step_run_q    <= '0;
            outlier_run_q <= '0;
            pred_q        <= ofs_q;
            pred_valid_q  <= 1'b1;
            state_q       <= SRV_TRACK;
          end
        endcase
      end

      // step handshake
      if (seq_q == ST_WAIT) begin
        if (step_ack) begin
          step_req_q <= 1'b0;
          evt_q.step <= 1'b1;
          if (state_q == SRV_STEP_RUN) begin
            state_q <= SRV_TRACK;
          end
        end else if (sw_step || !en_in_q) begin
          step_req_q <= 1'b0;
          if (state_q == SRV_STEP_RUN) begin
            state_q <= SRV_TRACK;
          end
        end
      end

      // restart after a software step
      if (restart_now) begin
        restart_q     <= sw_step;
        first_q       <= 1'b1;
        pred_valid_q  <= 1'b0;
        step_run_q    <= '0;
        outlier_run_q <= '0;
        if (state_q == SRV_STEP_RUN) begin
          state_q <= SRV_TRACK;
        end
      end

      // holdover entry
      if (hold_enter) begin
        state_q          <= SRV_HOLDOVER;
        first_q          <= 1'b1;
        pred_valid_q     <= 1'b0;
        step_run_q       <= '0;
        outlier_run_q    <= '0;
        adj_q            <= freq_q;
        evt_q.hold_enter <= 1'b1;
      end

      // a new source starts over without prediction or runs
      if (src_change) begin
        first_q       <= 1'b1;
        pred_valid_q  <= 1'b0;
        step_run_q    <= '0;
        outlier_run_q <= '0;
        if (state_q == SRV_STEP_RUN && !step_req_q) begin
          state_q <= SRV_TRACK;
        end
      end

      // enable clears the loop, disable turns it off
      if (enable_rise || enable_fall) begin
        state_q       <= enable_rise ? SRV_TRACK : SRV_OFF;
        first_q       <= 1'b1;
        pred_valid_q  <= 1'b0;
        step_run_q    <= '0;
        outlier_run_q <= '0;
        freq_q        <= '0;
        adj_q         <= '0;
        step_req_q    <= 1'b0;
        restart_q     <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Rate word
  // ==========================================================================

  // The nominal rate is registered on entry, and the add takes two stages
  // whose halves always belong to one adjustment.
  localparam int RATE_LOW_W = RATE_W / 2;
  localparam int RATE_HIGH_W = RATE_W - RATE_LOW_W;

  logic [ RATE_LOW_W-1:0] rate_low_q;
  logic                   rate_carry_q;
  logic [RATE_HIGH_W-1:0] nominal_high_q;
  logic [     RATE_W-1:0] nominal_q;
  logic [RATE_HIGH_W-1:0] adj_high_q;
  logic [     RATE_W-1:0] rate_q;
  logic [     RATE_W-1:0] adj_rate;

  assign adj_rate = adj_q[RATE_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_low_q     <= '0;
      rate_carry_q   <= 1'b0;
      nominal_high_q <= '0;
      nominal_q      <= RATE_NOMINAL;
      adj_high_q     <= '0;
      rate_q         <= RATE_NOMINAL;
    end else begin
      nominal_q <= nominal;
      {rate_carry_q, rate_low_q} <= {1'b0, nominal_q[RATE_LOW_W-1:0]} + {1'b0, adj_rate[RATE_LOW_W-1:0]};
      nominal_high_q <= nominal_q[RATE_W-1:RATE_LOW_W];
      adj_high_q <= adj_rate[RATE_W-1:RATE_LOW_W];
      rate_q <= {nominal_high_q + adj_high_q + RATE_HIGH_W'(rate_carry_q), rate_low_q};
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign rate = rate_q;
  assign step_req = step_req_q;
  assign step = step_q;

  assign stat.state = state_q;
  assign stat.step_run = step_run_q;
  assign stat.outlier_run = outlier_run_q;
  assign stat.step_wait = step_req_q;
  assign stat.offset = stat_ofs_q;
  assign stat.freq = freq_q;
  assign stat.adj = adj_q;

  assign evt = evt_q;

  logic unused_inputs;
  assign unused_inputs = ^{cfg_q.src, cfg_q.interval, tod.sec, tod.ns, tod.frac, tod.epoch, adj_q[ADJ_W-1:RATE_W], mul_high_sum[HIGH_W-1], mul_high_carry[HIGH_W-1], mul_busy};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic signed [ADJ_W:0] adj_signed;
  logic signed [ADJ_W:0] limit_signed;

  assign adj_signed   = signed'({stat.adj[ADJ_W-1], stat.adj});
  assign limit_signed = signed'({1'b0, ADJ_W'(limit_q)});

  a_step_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    step_req && !step_ack && !sw_step && en_in_q |=> step_req && $stable(
      step
  ));

  a_ack_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) step_ack |-> step_req);

  a_step_ns_range :
  assert property (@(posedge clk) disable iff (!rst_n) step_req |-> step.ns < NS_PER_SEC);

  a_adj_in_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    evt.update && evt.kind != UPD_REJECT |-> adj_signed <= limit_signed &&
        adj_signed >= -limit_signed);

  a_req_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !step_req);

  a_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_q != ST_IDLE |-> !pps_smp_ready && !mbx_smp_ready);

  a_update_once :
  assert property (@(posedge clk) disable iff (!rst_n) evt.update |=> !evt.update);

  a_update_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) seq_q == ST_SETUP |-> $past(take_used));

  a_outlier_is_update :
  assert property (@(posedge clk) disable iff (!rst_n)
    evt.outlier |-> evt.update && evt.kind == UPD_REJECT);

  a_off_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) (state_q == SRV_OFF) == !cfg_q.en);

  a_off_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !cfg_q.en |-> !step_req && adj_q == '0 && freq_q == '0);

  a_wait_has_req :
  assert property (@(posedge clk) disable iff (!rst_n) step_req |-> seq_q == ST_WAIT);

  a_mul_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) mul_start |-> !mul_busy);

  // registered enables against the decode of the current state
  a_op_enable :
  assert property (@(posedge clk) disable iff (!rst_n) op_state == is_op_state(seq_q));

  a_mul_enable :
  assert property (@(posedge clk) disable iff (!rst_n) mul_state == is_mul_state(seq_q));

  a_state_hot :
  assert property (@(posedge clk) disable iff (!rst_n) seq_hot_q == ST_COUNT'(1) << seq_q);

  a_phase_enables :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_load == (op_state && phase_q == '0) && mul_start == (mul_state && phase_q == '0) &&
    op_done == (op_state && phase_q == PHASE_W'(OP_LAST)));

  // a step lands exactly LANDING_EDGES cycles after it is seen
  a_landing_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sw_step || step_ack) && !flight_q |=> flight_q [* LANDING_EDGES] ##1 !flight_q &&
        landing_valid_q && landing_q == $past(
      tod.tb
  ));

  a_stale_not_used :
  assert property (@(posedge clk) disable iff (!rst_n) evt.stale |-> !evt.update && seq_q == ST_IDLE);

  a_flight_is_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_q == ST_STALE && op_done && take_flight_q |-> stale);

  a_hold_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) evt.hold_enter |-> state_q == SRV_HOLDOVER);

  // update grid, against a plain 64-bit evaluation of the rule
  logic [TB_W-1:0] gate_distance;
  logic [TB_W-1:0] next_gate_distance;
  logic [TB_W-1:0] gate_advanced;
  logic [TB_W-1:0] gate_restarted;
  logic            grid_done;

  assign gate_distance = smp_tb_q - gate_q + TB_W'(tolerance_q);
  assign next_gate_distance = gate_distance - TB_W'(interval_tb_q);
  assign gate_advanced = gate_q + TB_W'(interval_tb_q);
  assign gate_restarted = smp_tb_q + TB_W'(interval_tb_q);
  assign grid_done = seq_q == ST_GRID && op_done;

  a_gate_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_q == ST_GATE && op_done |-> grid_open == !gate_distance[TB_W-1]);

  a_gate_past :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_q == ST_GATE && op_done |-> grid_past == !next_gate_distance[TB_W-1]);

  a_grid_held :
  assert property (@(posedge clk) disable iff (!rst_n) $changed(gate_q) |-> $past(grid_done));

  a_grid_advance :
  assert property (@(posedge clk) disable iff (!rst_n)
    grid_done && !first_q && next_gate_distance[TB_W-1] |=> gate_q == $past(
      gate_advanced
  ));

  a_grid_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
    grid_done && (first_q || !next_gate_distance[TB_W-1]) |=> gate_q == $past(
      gate_restarted
  ));
`endif

endmodule
