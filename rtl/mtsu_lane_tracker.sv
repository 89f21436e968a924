// ============================================================================
// mtsu_lane_tracker.sv : maps lane cycles onto the time base
// ============================================================================

module mtsu_lane_tracker
  import mtsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input trk_cfg_t              trk_cfg,
    input logic     [  TB_W-1:0] tb,
    input logic     [RATE_W-1:0] rate,

    input logic [CYCLE_W-1:0] lane_gray,

    output trk_t trk,
    output logic reacq,
    output logic gray_jump
);

  // ==========================================================================
  // Formats
  // ==========================================================================

  // loop phase values: signed ns with 18 fraction bits
  localparam int PH_W = 24;
  localparam int PH_FRAC_W = 18;

  // time-base low segment carried with each sample
  localparam int SEG_W = 24;
  localparam int UP_W = TB_W - SEG_W;
  localparam int MID_W = 24;
  localparam int MLO_W = MID_W / 2;
  localparam int TOP_W = UP_W - MID_W;

  // frequency state: core cycles per lane cycle, 40 fraction bits
  localparam int FREQ_W = 42;
  localparam int FREQ_FRAC_W = 40;
  localparam int FREQ_LO_W = 14;
  localparam int FREQ_MID_W = 14;
  localparam int FREQ_HI_W = FREQ_W - FREQ_LO_W - FREQ_MID_W;

  // multiply operands: frequency as 1.23, rate as 1.31
  localparam int MF_W = 24;
  localparam int MR_W = 32;
  localparam int MP_W = MF_W + MR_W;
  localparam int MP_FRAC = (MF_W - 1) + (MR_W - 1);
  localparam int F_BYTES = MF_W / 8;
  localparam int R_BYTES = MR_W / 8;
  localparam int F_NIBBLES = MF_W / 4;

  localparam int RESID_SHIFT = 10;
  localparam int SETTLE_W = 20;
  localparam int SAME_RUN_W = 2;

  // cycles after reset before the first sample is used, which covers the
  // synchronizer and the first period from the multiply
  localparam int PRIME = 8;

  // 575 / 402.83203125 with 40 fraction bits
  localparam logic [FREQ_W-1:0] FREQ_NOMINAL = 42'd1569436233781;

  typedef logic signed [PH_W-1:0] phase_t;

  localparam trk_t TRK_RESET = '{
      t_last: '0,
      c_last: '0,
      ui: '0,
      acquired: 1'b0,
      degraded: 1'b1
  };

  typedef enum logic [1:0] {
    TRK_IDLE,
    TRK_ACQ,
    TRK_LOCK,
    TRK_HOLD
  } trk_state_e;

  // ==========================================================================
  // Input registers
  // ==========================================================================

  trk_cfg_t cfg_q;

  // One copy of the rate operand per frequency byte of the period
  // multiply, kept apart in synthesis to bound its fan-out.
  (* keep *)
  logic [F_BYTES-1:0][MR_W-1:0] rate_mul_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q      <= TRK_CFG_DEFAULT;
      rate_mul_q <= '0;
    end else begin
      cfg_q <= trk_cfg;
      for (int b = 0; b < F_BYTES; b++) begin
        rate_mul_q[b] <= rate[RATE_FRAC_W:RATE_FRAC_W-MR_W+1];
      end
    end
  end

  // ==========================================================================
  // Count sampling
  // ==========================================================================

  logic [CYCLE_W-1:0] gray_sync;
  logic [  SEG_W-1:0] tb_lo_q;
  logic [  PRIME-1:0] prime_q;
  logic               v1_q;
  logic [CYCLE_W-1:0] cnt1_q;
  logic               adv1_q;
  logic               same1_q;
  logic [  SEG_W-1:0] elo1_q;
  logic [  SEG_W-1:0] ndelta1_q;
  logic [CYCLE_W-1:0] cnt_in;

  mtsu_sync #(
      .WIDTH (CYCLE_W),
      .STAGES(2)
  ) u_gray_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (lane_gray),
      .q    (gray_sync)
  );

  assign cnt_in = gray2bin(gray_sync);

  // The synchronizer output in the cycle after edge k + 1 holds the count
  // sampled at edge k, so the time base is delayed one cycle to match. Each
  // sample is compared with the last one here, so that the classification
  // stage only selects.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tb_lo_q <= '0;
      prime_q <= '0;
      v1_q    <= 1'b0;
      cnt1_q    <= '0;
      adv1_q    <= 1'b0;
      same1_q   <= 1'b0;
      elo1_q    <= '0;
      ndelta1_q <= '0;
    end else begin
      tb_lo_q <= tb[SEG_W-1:0];
      prime_q <= {prime_q[PRIME-2:0], 1'b1};
      v1_q    <= prime_q[PRIME-1];
      cnt1_q    <= cnt_in;
      adv1_q    <= cnt_in == CYCLE_W'(cnt1_q + 1'b1);
      same1_q   <= cnt_in == cnt1_q;
      elo1_q    <= tb_lo_q;
      ndelta1_q <= elo1_q - tb_lo_q;
    end
  end

  // ==========================================================================
  // Step classification
  // ==========================================================================

  logic                 v2_q;
  logic                 adv2_q;
  logic                 same2_q;
  logic                 jump2_q;
  logic   [CYCLE_W-1:0] cnt2_q;
  logic   [  SEG_W-1:0] elo2_q;
  phase_t               period_q;
  phase_t               base2_q;
  phase_t               ndelta1_ph;
  logic                 both;
  logic                 adv;
  logic                 same;

  // Steps are classified from the comparisons made in the sampling stage.
  // The loop increment less the correction is selected here, a stage early,
  // so that only one add follows in the loop. It therefore takes the period
  // one cycle older, which makes no difference to a period that moves by
  // parts per billion.
  assign both       = v1_q && v2_q;
  assign adv        = both && adv1_q;
  assign same       = both && same1_q;
  assign ndelta1_ph = phase_t'({ndelta1_q[PH_W-3:0], 2'b00});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v2_q    <= 1'b0;
      adv2_q  <= 1'b0;
      same2_q <= 1'b0;
      jump2_q <= 1'b0;
      cnt2_q  <= '0;
      elo2_q  <= '0;
      base2_q <= '0;
    end else begin
      v2_q    <= v1_q;
      adv2_q  <= adv;
      same2_q <= same;
      jump2_q <= both && !adv && !same;
      cnt2_q  <= cnt1_q;
      elo2_q  <= elo1_q;
      base2_q <= adv ? period_q + ndelta1_ph : ndelta1_ph;
    end
  end

  // ==========================================================================
  // Acquisition control
  // ==========================================================================

  trk_state_e                  state_q;
  logic       [SAME_RUN_W-1:0] same_run_q;
  logic       [  SETTLE_W-1:0] settle_q;
  logic                        lost_q;
  logic                        init;
  logic                        run;
  logic                        restart;
  logic                        freeze;
  logic                        reacq_q;
  logic                        jump_q;

  assign freeze  = same2_q && (same_run_q == SAME_RUN_W'(2));
  assign restart = jump2_q || lost_q;

  always_comb begin
    init = 1'b0;
    run  = 1'b0;
    unique case (state_q)
      TRK_IDLE: init = v2_q;
      TRK_ACQ, TRK_LOCK: begin
        init = restart;
        run  = !restart && !freeze;
      end
      TRK_HOLD: init = !same2_q;
      default:  ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= TRK_IDLE;
      same_run_q <= '0;
      settle_q   <= '0;
      reacq_q    <= 1'b0;
      jump_q     <= 1'b0;
    end else begin
      reacq_q <= init && (state_q != TRK_IDLE);
      jump_q  <= jump2_q;

      if (!same2_q) begin
        same_run_q <= '0;
      end else if (same_run_q != SAME_RUN_W'(2)) begin
        same_run_q <= same_run_q + 1'b1;
      end

      if (init) begin
        state_q  <= TRK_ACQ;
        settle_q <= '0;
      end else if (state_q != TRK_IDLE && freeze) begin
        state_q <= TRK_HOLD;
      end else if (state_q == TRK_ACQ) begin
        if (settle_q >= cfg_q.settle) begin
          state_q <= TRK_LOCK;
        end else begin
          settle_q <= settle_q + 1'b1;
        end
      end
    end
  end

  assign reacq     = reacq_q;
  assign gray_jump = jump_q;

  // ==========================================================================
  // Phase loop
  // ==========================================================================

  phase_t               half_q;
  phase_t               neg_half_q;
  logic   [   UI_W-1:0] ui_q;
  phase_t               corr_q;
  phase_t               inc3_q;
  logic                 init3_q;
  logic                 run3_q;
  logic   [CYCLE_W-1:0] cnt3_q;
  logic   [  SEG_W-1:0] elo3_q;
  logic   [   UI_W-1:0] ui3_q;
  logic                 acq3_q;

  phase_t               ph4_q;
  logic                 run4_q;
  logic   [CYCLE_W-1:0] cnt4_q;
  logic   [   UI_W-1:0] ui4_q;
  logic                 acq4_q;

  // The delayed time-base segment is equal in every lane of a port. The
  // keep stops synthesis from merging it across the trackers, which left one
  // register driving the edge-time adders of all four lanes.
  (* keep *)
  logic   [  SEG_W-1:0] elo4_q;

  phase_t               err5_q;
  logic                 run5_q;
  logic   [        2:0] blank_q;
  logic                 live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inc3_q  <= '0;
      init3_q <= 1'b0;
      run3_q  <= 1'b0;
      cnt3_q  <= '0;
      elo3_q  <= '0;
      ui3_q   <= '0;
      acq3_q  <= 1'b0;
    end else begin
      inc3_q  <= run ? base2_q + corr_q : '0;
      init3_q <= init;
      run3_q  <= run;
      cnt3_q  <= cnt2_q;
      elo3_q  <= elo2_q;
      ui3_q   <= ui_q;
      acq3_q  <= (state_q == TRK_LOCK) && !init && !freeze;
    end
  end

  // phase of the last counted edge relative to its sampling edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ph4_q  <= '0;
      run4_q <= 1'b0;
      cnt4_q <= '0;
      elo4_q <= '0;
      ui4_q  <= '0;
      acq4_q <= 1'b0;
    end else begin
      // The increment is zero while the loop is held, so that the run
      // flag stays off the adder.
      if (init3_q) begin
        ph4_q <= neg_half_q;
      end else begin
        ph4_q <= ph4_q + inc3_q;
      end
      run4_q <= run3_q;
      cnt4_q <= cnt3_q;
      elo4_q <= elo3_q;
      ui4_q  <= ui3_q;
      acq4_q <= acq3_q;
    end
  end

  // Errors still in flight when acquisition restarts belong to the old fit
  // and are blanked, so a wound-up loop never reaches the fresh one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err5_q  <= '0;
      run5_q  <= 1'b0;
      blank_q <= '0;
    end else begin
      err5_q  <= neg_half_q - ph4_q;
      run5_q  <= run4_q;
      blank_q <= init ? '1 : (blank_q >> 1);
    end
  end

  assign live = run5_q && !init && (blank_q == '0);

  // ==========================================================================
  // Loop filter
  // ==========================================================================

  localparam int STEP_W = PH_W + FREQ_FRAC_W - PH_FRAC_W;

  logic signed [STEP_W-1:0] step6_q;
  logic                     run6_q;
  logic signed [STEP_W-1:0] step_wide;
  phase_t                   corr_next;
  logic                     err_big;

  assign corr_next = err5_q >>> cfg_q.kp_shift;

  assign step_wide = STEP_W'(err5_q) <<< (FREQ_FRAC_W - PH_FRAC_W);

  // more than 8 ns from the predicted mid-point means the loop lost the lane
  assign err_big   = (err5_q[PH_W-1:PH_W-3] != 3'b000) && (err5_q[PH_W-1:PH_W-3] != 3'b111);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_q  <= '0;
      step6_q <= '0;
      run6_q  <= 1'b0;
      lost_q  <= 1'b0;
    end else begin
      corr_q  <= live ? corr_next : '0;
      step6_q <= step_wide >>> cfg_q.ki_shift;
      run6_q  <= live;
      lost_q  <= live && err_big;
    end
  end

  // ==========================================================================
  // Frequency integrator
  // ==========================================================================

  // Each segment lags the one below by a cycle and takes its carry then.
  localparam int FREQ_UP_W = FREQ_W - FREQ_LO_W;

  logic [ FREQ_LO_W-1:0] freq_lo_q;
  logic [FREQ_MID_W-1:0] freq_mid_q;
  logic [ FREQ_HI_W-1:0] freq_hi_q;
  logic                  freq_cy_q;
  logic                  freq_mid_cy_q;
  logic [FREQ_MID_W-1:0] step_mid_q;
  logic [ FREQ_HI_W-1:0] step_top_q;
  logic [ FREQ_HI_W-1:0] step_hi_q;
  logic [ FREQ_LO_W-1:0] freq_lo_d_q;
  logic [ FREQ_LO_W-1:0] freq_lo_dd_q;
  logic [FREQ_MID_W-1:0] freq_mid_d_q;
  logic [   FREQ_LO_W:0] freq_lo_sum;
  logic [  FREQ_MID_W:0] freq_mid_sum;
  logic [    FREQ_W-1:0] step_ext;
  logic [ FREQ_UP_W-1:0] step_up;
  logic [    FREQ_W-1:0] freq_res;

  assign step_ext     = FREQ_W'(step6_q);
  assign step_up      = step_ext[FREQ_W-1:FREQ_LO_W];
  assign freq_lo_sum  = {1'b0, freq_lo_q} + {1'b0, step_ext[FREQ_LO_W-1:0]};
  assign freq_mid_sum = {1'b0, freq_mid_q} + {1'b0, step_mid_q} + (FREQ_MID_W + 1)'(freq_cy_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_lo_q     <= FREQ_NOMINAL[FREQ_LO_W-1:0];
      freq_mid_q    <= FREQ_NOMINAL[FREQ_UP_W-1:FREQ_LO_W];
      freq_hi_q     <= FREQ_NOMINAL[FREQ_W-1:FREQ_UP_W];
      freq_cy_q     <= 1'b0;
      freq_mid_cy_q <= 1'b0;
      step_mid_q    <= '0;
      step_top_q    <= '0;
      step_hi_q     <= '0;
      freq_lo_d_q   <= FREQ_NOMINAL[FREQ_LO_W-1:0];
      freq_lo_dd_q  <= FREQ_NOMINAL[FREQ_LO_W-1:0];
      freq_mid_d_q  <= FREQ_NOMINAL[FREQ_UP_W-1:FREQ_LO_W];
    end else if (init3_q) begin
      freq_lo_q     <= FREQ_NOMINAL[FREQ_LO_W-1:0];
      freq_mid_q    <= FREQ_NOMINAL[FREQ_UP_W-1:FREQ_LO_W];
      freq_hi_q     <= FREQ_NOMINAL[FREQ_W-1:FREQ_UP_W];
      freq_cy_q     <= 1'b0;
      freq_mid_cy_q <= 1'b0;
      step_mid_q    <= '0;
      step_top_q    <= '0;
      step_hi_q     <= '0;
      freq_lo_d_q   <= FREQ_NOMINAL[FREQ_LO_W-1:0];
      freq_lo_dd_q  <= FREQ_NOMINAL[FREQ_LO_W-1:0];
      freq_mid_d_q  <= FREQ_NOMINAL[FREQ_UP_W-1:FREQ_LO_W];
    end else begin
      if (run6_q) begin
        freq_lo_q  <= freq_lo_sum[FREQ_LO_W-1:0];
        freq_cy_q  <= freq_lo_sum[FREQ_LO_W];
        step_mid_q <= step_up[FREQ_MID_W-1:0];
        step_top_q <= step_up[FREQ_UP_W-1:FREQ_MID_W];
      end else begin
        freq_cy_q  <= 1'b0;
        step_mid_q <= '0;
        step_top_q <= '0;
      end
      freq_mid_q    <= freq_mid_sum[FREQ_MID_W-1:0];
      freq_mid_cy_q <= freq_mid_sum[FREQ_MID_W];
      step_hi_q     <= step_top_q;
      freq_hi_q     <= freq_hi_q + step_hi_q + FREQ_HI_W'(freq_mid_cy_q);
      freq_lo_d_q   <= freq_lo_q;
      freq_lo_dd_q  <= freq_lo_d_q;
      freq_mid_d_q  <= freq_mid_q;
    end
  end

  assign freq_res = {freq_hi_q, freq_mid_d_q, freq_lo_dd_q};

  // ==========================================================================
  // Period multiply
  // ==========================================================================

  // Frequency 1.23 times rate 1.31. Nibble by byte products are formed
  // first and joined into byte by byte products, then into bytes of the
  // frequency times halves of the rate, paired into four 16-bit partial
  // products, then summed in 16-bit digits.

  // One copy of the frequency operand per rate byte. The keep stops
  // synthesis from merging the copies back into one register with a
  // fan-out of about 40.
  (* keep *)
  logic [  R_BYTES-1:0][   MF_W-1:0]       mul_f_q;
  logic [F_NIBBLES-1:0][R_BYTES-1:0][11:0] nibble_q;
  logic [  F_BYTES-1:0][R_BYTES-1:0][15:0] byte_q;
  logic [         23:0]                    q00_q;
  logic [         23:0]                    q10_q;
  logic [         23:0]                    q20_q;
  logic [         23:0]                    q01_q;
  logic [         23:0]                    q11_q;
  logic [         23:0]                    q21_q;
  logic [         31:0]                    pp_ll_q;
  logic [         31:0]                    pp_lh_q;
  logic [         23:0]                    pp_hl_q;
  logic [         23:0]                    pp_hh_q;
  logic [         15:0]                    dig0_q;
  logic [         17:0]                    dig1_q;
  logic [         17:0]                    dig2_q;
  logic [          7:0]                    dig3_q;
  logic [         15:0]                    res0_q;
  logic [         15:0]                    res1_q;
  logic [         17:0]                    res2_q;
  logic [          7:0]                    res3_q;
  logic [     MP_W-1:0]                    prod;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_f_q  <= '0;
      nibble_q <= '0;
      byte_q   <= '0;
      q00_q    <= '0;
      q10_q    <= '0;
      q20_q    <= '0;
      q01_q    <= '0;
      q11_q    <= '0;
      q21_q    <= '0;
      pp_ll_q  <= '0;
      pp_lh_q  <= '0;
      pp_hl_q  <= '0;
      pp_hh_q  <= '0;
      dig0_q   <= '0;
      dig1_q   <= '0;
      dig2_q   <= '0;
      dig3_q   <= '0;
      res0_q   <= '0;
      res1_q   <= '0;
      res2_q   <= '0;
      res3_q   <= '0;
    end else begin
      // The frequency operand has registers of its own, so that the
      // integrator flops do not also drive the whole multiplier.
      for (int k = 0; k < R_BYTES; k++) begin
        mul_f_q[k] <= freq_res[FREQ_FRAC_W:FREQ_FRAC_W-MF_W+1];
      end

      // nibble by byte products
      for (int i = 0; i < F_NIBBLES; i++) begin
        for (int k = 0; k < R_BYTES; k++) begin
          nibble_q[i][k] <= mul_f_q[k][4*i+:4] * rate_mul_q[i/2][8*k+:8];
        end
      end

      // byte by byte products
      for (int i = 0; i < F_BYTES; i++) begin
        for (int k = 0; k < R_BYTES; k++) begin
          byte_q[i][k] <= 16'(nibble_q[2*i][k]) + {nibble_q[2*i+1][k], 4'h0};
        end
      end

      // bytes of the frequency times halves of the rate
      q00_q   <= 24'(byte_q[0][0]) + {byte_q[0][1], 8'h00};
      q10_q   <= 24'(byte_q[1][0]) + {byte_q[1][1], 8'h00};
      q20_q   <= 24'(byte_q[2][0]) + {byte_q[2][1], 8'h00};
      q01_q   <= 24'(byte_q[0][2]) + {byte_q[0][3], 8'h00};
      q11_q   <= 24'(byte_q[1][2]) + {byte_q[1][3], 8'h00};
      q21_q   <= 24'(byte_q[2][2]) + {byte_q[2][3], 8'h00};

      // partial products
      pp_ll_q <= {q10_q + 24'(q00_q[23:8]), q00_q[7:0]};
      pp_lh_q <= {q11_q + 24'(q01_q[23:8]), q01_q[7:0]};
      pp_hl_q <= q20_q;
      pp_hh_q <= q21_q;

      // digit sums
      dig0_q  <= pp_ll_q[15:0];
      dig1_q  <= 18'(pp_ll_q[31:16]) + 18'(pp_lh_q[15:0]) + 18'(pp_hl_q[15:0]);
      dig2_q  <= 18'(pp_lh_q[31:16]) + 18'(pp_hl_q[23:16]) + 18'(pp_hh_q[15:0]);
      dig3_q  <= pp_hh_q[23:16];

      // carry resolve
      res0_q  <= dig0_q;
      res1_q  <= dig1_q[15:0];
      res2_q  <= dig2_q + 18'(dig1_q[17:16]);
      res3_q  <= dig3_q;
    end
  end

  assign prod = {res3_q + 8'(res2_q[17:16]), res2_q[15:0], res1_q, res0_q};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      period_q   <= '0;
      half_q     <= '0;
      neg_half_q <= '0;
      ui_q       <= '0;
    end else begin
      period_q   <= phase_t'(prod[MP_W-1:MP_FRAC-PH_FRAC_W]);
      half_q     <= phase_t'(prod[MP_W-1:MP_FRAC-PH_FRAC_W+1]);
      neg_half_q <= -half_q;
      ui_q       <= prod[MP_W-1:MP_FRAC-(UI_FRAC_W-6)];
    end
  end

  // ==========================================================================
  // Residual monitor
  // ==========================================================================

  // The filter adds in two halves, the upper taking the carry a cycle later,
  // and its value is updated from a difference taken from the realigned
  // halves. Both lags are harmless at this time constant.
  localparam int RESID_LO_W = PH_W / 2;
  localparam int RESID_HI_W = PH_W - RESID_LO_W;

  logic   [RESID_LO_W-1:0] resid_lo_q;
  logic   [RESID_LO_W-1:0] resid_lo_d_q;
  logic   [RESID_HI_W-1:0] resid_hi_q;
  logic                    resid_cy_q;
  logic   [RESID_HI_W-1:0] resid_inc_hi_q;
  logic   [  RESID_LO_W:0] resid_lo_sum;
  phase_t                  resid_inc;
  phase_t                  resid;
  phase_t                  resid_diff_q;
  phase_t                  resid_next;
  logic   [      PH_W-1:0] resid_abs_q;
  logic                    resid_bad_q;

  assign resid        = {resid_hi_q, resid_lo_d_q};
  assign resid_next   = err5_q - resid;
  assign resid_inc    = resid_diff_q >>> RESID_SHIFT;
  assign resid_lo_sum = {1'b0, resid_lo_q} + {1'b0, resid_inc[RESID_LO_W-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resid_lo_q     <= '0;
      resid_lo_d_q   <= '0;
      resid_hi_q     <= '0;
      resid_cy_q     <= 1'b0;
      resid_inc_hi_q <= '0;
      resid_diff_q   <= '0;
      resid_abs_q    <= '0;
      resid_bad_q    <= 1'b0;
    end else if (init3_q) begin
      resid_lo_q     <= '0;
      resid_lo_d_q   <= '0;
      resid_hi_q     <= '0;
      resid_cy_q     <= 1'b0;
      resid_inc_hi_q <= '0;
      resid_diff_q   <= '0;
      resid_abs_q    <= '0;
      resid_bad_q    <= 1'b0;
    end else begin
      resid_diff_q   <= live ? resid_next : '0;
      resid_lo_q     <= resid_lo_sum[RESID_LO_W-1:0];
      resid_cy_q     <= resid_lo_sum[RESID_LO_W];
      resid_inc_hi_q <= resid_inc[PH_W-1:RESID_LO_W];
      resid_hi_q     <= resid_hi_q + resid_inc_hi_q + RESID_HI_W'(resid_cy_q);
      resid_lo_d_q   <= resid_lo_q;
      resid_abs_q    <= resid[PH_W-1] ? -resid : resid;
      resid_bad_q    <= resid_abs_q[PH_W-1:PH_FRAC_W-TB_FRAC_W] > (PH_W - 2)'(cfg_q.resid_thresh);
    end
  end

  // ==========================================================================
  // Edge time
  // ==========================================================================

  // t_last is the time base at the sampling edge plus the loop phase. The
  // upper time-base bits are taken from the current tb, less one where its
  // low segment has wrapped since the sample.
  localparam int LH_W = SEG_W / 2;

  logic        [SEG_W-1:0] ph_lo;
  logic        [   LH_W:0] lo_low_sum;
  logic        [   LH_W:0] lo_high_sum;
  logic        [   LH_W:0] lo_high_diff;
  logic        [SEG_W-1:0] lo_sum;
  logic                    lo_carry;
  logic        [      1:0] lo_borrow;
  logic                    lo_wrap;
  logic        [SEG_W-1:0] lo1_q;
  logic signed [      2:0] cy1_q;
  logic        [ UP_W-1:0] up1_q;
  logic        [MID_W-1:0] mid_sum;
  logic        [MLO_W-1:0] mid_lo_sum;
  logic signed [      1:0] mid_lo_carry;
  logic signed [      1:0] mid_carry;
  logic        [SEG_W-1:0] lo2_q;
  logic        [MID_W-1:0] mid2_q;
  logic signed [      1:0] cy2_q;
  logic        [TOP_W-1:0] top2_q;
  trk_t                    out1_q;
  trk_t                    out2_q;
  trk_t                    out3_q;

  // The low segment is a carry-select add. Its upper half is formed both as
  // a sum and, for an incoming carry, as a difference with the complement
  // (x - ~y = x + y + 1, with the carry out inverted), so that the two are
  // never merged into one chain. The net carry is the adder carry less the
  // phase sign and the wrap, which are ready early.
  assign ph_lo = SEG_W'(ph4_q >>> (PH_FRAC_W - TB_FRAC_W));
  assign lo_low_sum = {1'b0, elo4_q[LH_W-1:0]} + {1'b0, ph_lo[LH_W-1:0]};
  assign lo_high_sum = {1'b0, elo4_q[SEG_W-1:LH_W]} + {1'b0, ph_lo[SEG_W-1:LH_W]};
  assign lo_high_diff = {1'b0, elo4_q[SEG_W-1:LH_W]} - {1'b0, ~ph_lo[SEG_W-1:LH_W]};
  assign lo_sum = {
    lo_low_sum[LH_W] ? lo_high_diff[LH_W-1:0] : lo_high_sum[LH_W-1:0], lo_low_sum[LH_W-1:0]
  };
  assign lo_carry = lo_low_sum[LH_W] ? !lo_high_diff[LH_W] : lo_high_sum[LH_W];
  assign lo_wrap = tb[SEG_W-1:0] < elo4_q;
  assign lo_borrow = 2'(ph4_q[PH_W-1]) + 2'(lo_wrap);

  // The carries out of the middle segment and of its low half are decoded
  // from their values, because the incoming carry is only -2 to +1. This
  // keeps them off the adder chains.
  function automatic logic signed [1:0] carry_out(input logic [MID_W-1:0] value, input int width,
                                                  input logic signed [2:0] carry_in);
    logic [MID_W-1:0] mask;
    logic             ones;
    logic             zero;
    logic             one;
    mask = (MID_W'(1) << width) - 1'b1;
    ones = (value & mask) == mask;
    zero = (value & mask) == '0;
    one  = (value & mask) == MID_W'(1);
    if (carry_in == 3'sd1 && ones) begin
      return 2'sd1;
    end else if ((carry_in == -3'sd1 && zero) || (carry_in == -3'sd2 && (zero || one))) begin
      return -2'sd1;
    end
    return 2'sd0;
  endfunction

  assign mid_lo_sum   = up1_q[MLO_W-1:0] + MLO_W'(cy1_q);
  assign mid_lo_carry = carry_out(up1_q[MID_W-1:0], MLO_W, cy1_q);
  assign mid_sum      = {up1_q[MID_W-1:MLO_W] + (MID_W - MLO_W)'(mid_lo_carry), mid_lo_sum};
  assign mid_carry    = carry_out(up1_q[MID_W-1:0], MID_W, cy1_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lo1_q  <= '0;
      cy1_q  <= '0;
      up1_q  <= '0;
      lo2_q  <= '0;
      mid2_q <= '0;
      cy2_q  <= '0;
      top2_q <= '0;
      out1_q <= TRK_RESET;
      out2_q <= TRK_RESET;
      out3_q <= TRK_RESET;
    end else begin
      // low segment and net carry
      lo1_q           <= lo_sum;
      cy1_q           <= lo_carry ? 3'sd1 - 3'(lo_borrow) : -3'(lo_borrow);
      up1_q           <= tb[TB_W-1:SEG_W];

      out1_q.c_last   <= cnt4_q;
      out1_q.ui       <= ui4_q;
      out1_q.acquired <= acq4_q;
      out1_q.degraded <= !acq4_q || resid_bad_q;
      out1_q.t_last   <= '0;

      // middle segment
      lo2_q           <= lo1_q;
      mid2_q          <= mid_sum;
      cy2_q           <= mid_carry;
      top2_q          <= up1_q[UP_W-1:MID_W];
      out2_q          <= out1_q;

      // top segment
      out3_q          <= out2_q;
      out3_q.t_last   <= {top2_q + TOP_W'(cy2_q), mid2_q, lo2_q};
    end
  end

  assign trk = out3_q;

  // bits below the used precision
  logic unused_bits;
  assign unused_bits = ^{rate[RATE_W-1:RATE_FRAC_W+1], rate[RATE_FRAC_W-MR_W:0], ndelta1_q[SEG_W-1:PH_W-2], step6_q[STEP_W-1:FREQ_W],
                         freq_res[FREQ_W-1], freq_res[FREQ_FRAC_W-MF_W:0], prod[MP_FRAC-(UI_FRAC_W-6)-1:0],
                         resid_abs_q[PH_FRAC_W-TB_FRAC_W-1:0]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_acq_not_degraded :
  assert property (@(posedge clk) disable iff (!rst_n) !trk.acquired |-> trk.degraded);

  a_jump_restarts :
  assert property (@(posedge clk) disable iff (!rst_n) gray_jump && $past(
      state_q
  ) != TRK_IDLE |-> reacq);

  a_hold_unacquired :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == TRK_HOLD |-> ##4 !trk.acquired);

  a_lock_after_settle :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == TRK_ACQ && $past(
      state_q
  ) != TRK_ACQ |-> settle_q == '0);

  a_rate_range :
  assert property (@(posedge clk) disable iff (!rst_n) rate[RATE_W-1:RATE_FRAC_W+1] == '0);

  a_step_legal :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({adv2_q, same2_q, jump2_q}));

  a_restart_nominal_freq :
  assert property (@(posedge clk) disable iff (!rst_n) init3_q ##1 !init3_q |=> freq_hi_q ==
      FREQ_NOMINAL[FREQ_W-1:FREQ_UP_W]);
`endif

endmodule
