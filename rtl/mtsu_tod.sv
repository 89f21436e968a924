// ============================================================================
// mtsu_tod.sv : time-of-day counter, time base and PPS output
// ============================================================================

module mtsu_tod
  import mtsu_pkg::*;
#(
    // reset value of the unstepped nanoseconds, so a testbench can reach the
    // rollover without a step
    parameter logic [NS_W-1:0] NS_RESET = '0
) (
    input logic clk,
    input logic rst_n,

    input tod_cfg_t tod_cfg,
    input logic     step_valid,
    input step_t    step,
    input logic     zstep_req,

    output tod_t              tod,
    output logic [RATE_W-1:0] rate,

    output logic       pps_out,
    output logic [7:0] pps_code
);

  // ==========================================================================
  // Formats
  // ==========================================================================

  localparam int RHALF_W = RATE_W / 2;
  localparam int LIM_W = 32;
  localparam int FLO_W = 20;
  localparam int FHI_W = RATE_FRAC_W - FLO_W;
  localparam int RINT_W = RATE_W - RATE_FRAC_W;
  localparam int INC_W = RINT_W + 1;
  localparam int EI_W = TB_W - TB_FRAC_W;
  localparam int EHALF_W = EI_W / 2;
  localparam int NSL_W = 15;
  localparam int NSH_W = NS_W - NSL_W;
  localparam int SHALF_W = SEC_W / 2;
  localparam int SQTR_W = SEC_W / 4;

  // 10^9 split at bit 15
  localparam logic [NSH_W-1:0] NS_H = NSH_W'(30517);
  localparam logic [NSL_W-1:0] NS_L = NSL_W'(18944);

  // cycles from the aligned time to the published bus, the PPS lead
  localparam int PPS_LEAD = 16;

  // cycles between two applies, so the normalizing pipeline drains first
  localparam int GAP_CYCLES = 8;

  // one-hot, so each step of the sequence enables its registers from one bit
  typedef enum logic [11:0] {
    STP_IDLE    = 12'b000000000001,
    STP_PREP_LO = 12'b000000000010,
    STP_PREP_HI = 12'b000000000100,
    STP_NS_LO   = 12'b000000001000,
    STP_NS_HI   = 12'b000000010000,
    STP_NORM_LO = 12'b000000100000,
    STP_NORM_HI = 12'b000001000000,
    STP_SEC_LO  = 12'b000010000000,
    STP_SEC_HI  = 12'b000100000000,
    STP_WAIT    = 12'b001000000000,
    STP_APPLY   = 12'b010000000000,
    STP_GAP     = 12'b100000000000
  } stp_state_e;

  // ==========================================================================
  // Configuration register
  // ==========================================================================

  tod_cfg_t cfg_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= TOD_CFG_DEFAULT;
    end else begin
      cfg_q <= tod_cfg;
    end
  end

  // ==========================================================================
  // Rate clamp
  // ==========================================================================

  logic [       RATE_W-1:0] rate_c1_q;
  logic [      RHALF_W-1:0] nom_c1_q;
  logic [LIM_W-RHALF_W-1:0] lim_c1_q;
  logic [        RHALF_W:0] hi_lo_c1_q;
  logic [        RHALF_W:0] lo_lo_c1_q;
  logic [       RATE_W-1:0] rate_c2_q;
  logic [       RATE_W-1:0] hi_c2_q;
  logic [       RATE_W-1:0] lo_c2_q;
  logic [       RATE_W-1:0] rate_c3_q;
  logic [       RATE_W-1:0] hi_c3_q;
  logic [       RATE_W-1:0] lo_c3_q;
  logic                     max_gt_hi_q;
  logic                     max_eq_hi_q;
  logic                     max_gt_lo_q;
  logic                     min_lt_hi_q;
  logic                     min_eq_hi_q;
  logic                     min_lt_lo_q;
  logic [              3:0] rate_vld_q;
  logic [       RATE_W-1:0] rate_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_c1_q   <= '0;
      nom_c1_q    <= '0;
      lim_c1_q    <= '0;
      hi_lo_c1_q  <= '0;
      lo_lo_c1_q  <= '0;
      rate_c2_q   <= '0;
      hi_c2_q     <= '0;
      lo_c2_q     <= '0;
      rate_c3_q   <= '0;
      hi_c3_q     <= '0;
      lo_c3_q     <= '0;
      max_gt_hi_q <= 1'b0;
      max_eq_hi_q <= 1'b0;
      max_gt_lo_q <= 1'b0;
      min_lt_hi_q <= 1'b0;
      min_eq_hi_q <= 1'b0;
      min_lt_lo_q <= 1'b0;
      rate_vld_q  <= '0;
      rate_q      <= RATE_NOMINAL;
    end else begin
      // limits, low halves
      rate_c1_q <= cfg_q.rate;
      nom_c1_q <= cfg_q.nominal[RATE_W-1:RHALF_W];
      lim_c1_q <= cfg_q.rate_limit[LIM_W-1:RHALF_W];
      hi_lo_c1_q <= {1'b0, cfg_q.nominal[RHALF_W-1:0]} + {1'b0, cfg_q.rate_limit[RHALF_W-1:0]};
      lo_lo_c1_q <= {1'b0, cfg_q.nominal[RHALF_W-1:0]} - {1'b0, cfg_q.rate_limit[RHALF_W-1:0]};

      // limits, high halves
      rate_c2_q <= rate_c1_q;
      hi_c2_q <= {
        nom_c1_q + RHALF_W'(lim_c1_q) + RHALF_W'(hi_lo_c1_q[RHALF_W]), hi_lo_c1_q[RHALF_W-1:0]
      };
      lo_c2_q <= {
        nom_c1_q - RHALF_W'(lim_c1_q) - RHALF_W'(lo_lo_c1_q[RHALF_W]), lo_lo_c1_q[RHALF_W-1:0]
      };

      // compare by halves
      rate_c3_q <= rate_c2_q;
      hi_c3_q <= hi_c2_q;
      lo_c3_q <= lo_c2_q;
      max_gt_hi_q <= rate_c2_q[RATE_W-1:RHALF_W] > hi_c2_q[RATE_W-1:RHALF_W];
      max_eq_hi_q <= rate_c2_q[RATE_W-1:RHALF_W] == hi_c2_q[RATE_W-1:RHALF_W];
      max_gt_lo_q <= rate_c2_q[RHALF_W-1:0] > hi_c2_q[RHALF_W-1:0];
      min_lt_hi_q <= rate_c2_q[RATE_W-1:RHALF_W] < lo_c2_q[RATE_W-1:RHALF_W];
      min_eq_hi_q <= rate_c2_q[RATE_W-1:RHALF_W] == lo_c2_q[RATE_W-1:RHALF_W];
      min_lt_lo_q <= rate_c2_q[RHALF_W-1:0] < lo_c2_q[RHALF_W-1:0];

      // applied rate
      rate_vld_q <= {rate_vld_q[2:0], 1'b1};
      if (rate_vld_q[3]) begin
        if (max_gt_hi_q || (max_eq_hi_q && max_gt_lo_q)) begin
          rate_q <= hi_c3_q;
        end else if (min_lt_hi_q || (min_eq_hi_q && min_lt_lo_q)) begin
          rate_q <= lo_c3_q;
        end else begin
          rate_q <= rate_c3_q;
        end
      end
    end
  end

  assign rate = rate_q;

  // ==========================================================================
  // Fraction accumulator
  // ==========================================================================

  // Shared by the time base and the time of day, since a step never touches
  // the fraction. Each segment takes the carry of the one below a cycle late.
  logic [       FLO_W-1:0] f0_q;
  logic                    c0_q;
  logic [RATE_W-FLO_W-1:0] rhi_q;
  logic [       FHI_W-1:0] f1_q;
  logic                    c1_q;
  logic [      RINT_W-1:0] rint_q;
  logic [       INC_W-1:0] inc_q;
  logic [         NSL_W:0] inc_l_q;
  logic [         FLO_W:0] f0_sum;
  logic [         FHI_W:0] f1_sum;
  logic [       INC_W-1:0] inc_next;

  assign f0_sum   = {1'b0, f0_q} + {1'b0, rate_q[FLO_W-1:0]};
  assign f1_sum   = {1'b0, f1_q} + {1'b0, rhi_q[FHI_W-1:0]} + (FHI_W + 1)'(c0_q);
  assign inc_next = INC_W'(rint_q) + INC_W'(c1_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f0_q    <= '0;
      c0_q    <= 1'b0;
      rhi_q   <= '0;
      f1_q    <= '0;
      c1_q    <= 1'b0;
      rint_q  <= '0;
      inc_q   <= '0;
      inc_l_q <= '0;
    end else begin
      f0_q    <= f0_sum[FLO_W-1:0];
      c0_q    <= f0_sum[FLO_W];
      rhi_q   <= rate_q[RATE_W-1:FLO_W];
      f1_q    <= f1_sum[FHI_W-1:0];
      c1_q    <= f1_sum[FHI_W];
      rint_q  <= rhi_q[RATE_W-FLO_W-1:FHI_W];
      inc_q   <= inc_next;
      inc_l_q <= (NSL_W + 1)'(inc_next) - (NSL_W + 1)'(NS_L);
    end
  end

  // ==========================================================================
  // Time base and unstepped time of day
  // ==========================================================================

  logic [EHALF_W-1:0] e0_q;
  logic               ce0_q;
  logic [EHALF_W-1:0] e1_q;
  logic [  NSL_W-1:0] nl_q;
  logic               cnl_q;
  logic               wrap_q;
  logic [  NSH_W-1:0] nh_q;
  logic               top_q;
  logic [SHALF_W-1:0] s0_q;
  logic               cs0_q;
  logic [SHALF_W-1:0] s1_q;
  logic [  EHALF_W:0] e0_sum;
  logic [    NSL_W:0] nl_sum;
  logic [    NSL_W:0] nl_sum_wrap;
  logic [  SHALF_W:0] s0_sum;

  assign e0_sum      = {1'b0, e0_q} + (EHALF_W + 1)'(inc_q);
  assign nl_sum      = {1'b0, nl_q} + (NSL_W + 1)'(inc_q);
  assign nl_sum_wrap = {1'b0, nl_q} + inc_l_q;
  assign s0_sum      = {1'b0, s0_q} + (SHALF_W + 1)'(wrap_q);

  // The rollover test only looks at the low nanosecond segment. top_q says
  // the high segment holds the top of the second, and it may lag by two
  // cycles because the low segment then needs thousands of cycles to reach
  // NS_L.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e0_q   <= '0;
      ce0_q  <= 1'b0;
      e1_q   <= '0;
      nl_q   <= NS_RESET[NSL_W-1:0];
      cnl_q  <= 1'b0;
      wrap_q <= 1'b0;
      nh_q   <= NS_RESET[NS_W-1:NSL_W];
      top_q  <= (NS_RESET[NS_W-1:NSL_W] == NS_H);
      s0_q   <= '0;
      cs0_q  <= 1'b0;
      s1_q   <= '0;
    end else begin
      // time base
      e0_q  <= e0_sum[EHALF_W-1:0];
      ce0_q <= e0_sum[EHALF_W];
      e1_q  <= e1_q + EHALF_W'(ce0_q);

      // nanoseconds
      if (top_q && !nl_sum_wrap[NSL_W]) begin
        nl_q   <= nl_sum_wrap[NSL_W-1:0];
        cnl_q  <= 1'b0;
        wrap_q <= 1'b1;
      end else begin
        nl_q   <= nl_sum[NSL_W-1:0];
        cnl_q  <= nl_sum[NSL_W];
        wrap_q <= 1'b0;
      end
      nh_q  <= wrap_q ? '0 : nh_q + NSH_W'(cnl_q);
      top_q <= (nh_q == NS_H) && !wrap_q;

      // seconds
      s0_q  <= s0_sum[SHALF_W-1:0];
      cs0_q <= s0_sum[SHALF_W];
      s1_q  <= s1_q + SHALF_W'(cs0_q);
    end
  end

  // ==========================================================================
  // Segment alignment
  // ==========================================================================

  // f1 is one cycle behind the increment, nl and e0 three, nh, e1 and s0
  // four, s1 five. Everything is realigned to s1.
  logic [        3:0][ FRAC_W-1:0] frac_d_q;
  logic [        1:0][EHALF_W-1:0] e0_d_q;
  logic [        1:0][  NSL_W-1:0] nl_d_q;
  logic [EHALF_W-1:0]              e1_d_q;
  logic [  NSH_W-1:0]              nh_d_q;
  logic [SHALF_W-1:0]              s0_d_q;

  logic [   TB_W-1:0]              al_tb;
  logic [   NS_W-1:0]              al_ns;
  logic [  SEC_W-1:0]              al_sec;
  logic [ FRAC_W-1:0]              al_frac;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frac_d_q <= '0;
      e0_d_q   <= '0;
      nl_d_q   <= {2{NS_RESET[NSL_W-1:0]}};
      e1_d_q   <= '0;
      nh_d_q   <= NS_RESET[NS_W-1:NSL_W];
      s0_d_q   <= '0;
    end else begin
      frac_d_q <= {frac_d_q[2:0], f1_q[FHI_W-1:FHI_W-FRAC_W]};
      e0_d_q   <= {e0_d_q[0], e0_q};
      nl_d_q   <= {nl_d_q[0], nl_q};
      e1_d_q   <= e1_q;
      nh_d_q   <= nh_q;
      s0_d_q   <= s0_q;
    end
  end

  assign al_frac = frac_d_q[3];
  assign al_tb   = {e1_d_q, e0_d_q[1], frac_d_q[3]};
  assign al_ns   = {nh_d_q, nl_d_q[1]};
  assign al_sec  = {s1_q, s0_d_q};

  // ==========================================================================
  // Step sequencer
  // ==========================================================================

  // A step is turned into a new offset (seconds, nanoseconds) that is added
  // to the unstepped time. Negative steps add 10^9 - ns and the complement
  // of the seconds, so one normalizing path serves both signs.
  stp_state_e               stp_q;
  logic                     pend_step_q;
  logic                     pend_zero_q;
  step_t                    step_q;
  logic       [   NS_W-1:0] add_ns_q;
  logic       [  SEC_W-1:0] add_sec_q;
  logic       [     NS_W:0] sum_ns_q;
  logic       [    NSL_W:0] norm_lo_q;
  logic       [   NS_W-1:0] next_ns_q;
  logic                     next_cy_q;
  logic       [  SHALF_W:0] sec_lo_q;
  logic       [SHALF_W-1:0] sec_hi_q;
  logic       [  SEC_W-1:0] next_sec_q;
  logic                     real_q;
  logic       [        3:0] gap_q;
  logic                     apply_d_q;
  logic                     grid_q;
  logic                     grid_d_q;

  logic       [   NS_W-1:0] off_ns_q;
  logic       [  SEC_W-1:0] off_sec_q;
  logic       [  NSH_W-1:0] old_ns_q;
  logic       [  SEC_W-1:0] old_sec_q;
  logic       [EPOCH_W-1:0] epoch_q;
  logic                     apply;
  logic                     pps_ready;
  logic                     grid_ready;

  logic       [    NSL_W:0] prep_lo;
  logic       [    NSH_W:0] norm_hi;

  assign apply = (stp_q == STP_APPLY);
  assign prep_lo = (NSL_W + 1)'(NS_L) - (NSL_W + 1)'(add_ns_q[NSL_W-1:0]);
  assign norm_hi = {1'b0, sum_ns_q[NS_W-1:NSL_W]} - (NSH_W + 1)'(NS_H)
                   - (NSH_W + 1)'(norm_lo_q[NSL_W]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stp_q       <= STP_IDLE;
      pend_step_q <= 1'b0;
      pend_zero_q <= 1'b0;
      step_q      <= '0;
      add_ns_q    <= '0;
      add_sec_q   <= '0;
      sum_ns_q    <= '0;
      norm_lo_q   <= '0;
      next_ns_q   <= '0;
      next_cy_q   <= 1'b0;
      sec_lo_q    <= '0;
      sec_hi_q    <= '0;
      next_sec_q  <= '0;
      real_q      <= 1'b0;
      gap_q       <= '0;
      apply_d_q   <= 1'b0;
      grid_q      <= 1'b0;
      grid_d_q    <= 1'b0;
      off_ns_q    <= '0;
      off_sec_q   <= '0;
      old_ns_q    <= '0;
      old_sec_q   <= '0;
      epoch_q     <= '0;
    end else begin
      apply_d_q <= apply;

      // A new PPS grid without a step is switched in where an apply would be
      grid_q <= grid_ready;
      grid_d_q <= grid_q;

      // Both halves of the seconds are summed every cycle, outside the state
      // decode. Their operands are stable from STP_SEC_LO to STP_SEC_HI.
      sec_lo_q  <= {1'b0, off_sec_q[SHALF_W-1:0]} + {1'b0, add_sec_q[SHALF_W-1:0]}
                   + (SHALF_W + 1)'(next_cy_q);
      sec_hi_q <= off_sec_q[SEC_W-1:SHALF_W] + add_sec_q[SEC_W-1:SHALF_W];

      // requests
      if (step_valid) begin
        pend_step_q <= 1'b1;
        step_q      <= step;
      end else if (stp_q == STP_IDLE && pend_step_q) begin
        pend_step_q <= 1'b0;
      end
      if (zstep_req) begin
        pend_zero_q <= 1'b1;
      end else if (apply) begin
        pend_zero_q <= 1'b0;
      end

      unique case (stp_q)
        STP_IDLE: begin
          if (pend_step_q) begin
            add_ns_q  <= step_q.ns;
            add_sec_q <= step_q.sec;
            real_q    <= 1'b1;
            stp_q     <= step_q.neg ? STP_PREP_LO : STP_NS_LO;
          end else if (pend_zero_q) begin
            next_ns_q  <= off_ns_q;
            next_sec_q <= off_sec_q;
            real_q     <= 1'b0;
            stp_q      <= STP_APPLY;
          end
        end

        // 10^9 - ns and the complement of the seconds
        STP_PREP_LO: begin
          norm_lo_q <= prep_lo;
          add_sec_q <= ~add_sec_q;
          stp_q     <= STP_PREP_HI;
        end
        STP_PREP_HI: begin
          add_ns_q <= {
            NS_H - add_ns_q[NS_W-1:NSL_W] - NSH_W'(norm_lo_q[NSL_W]), norm_lo_q[NSL_W-1:0]
          };
          stp_q <= STP_NS_LO;
        end

        // offset plus step, nanoseconds
        STP_NS_LO: begin
          sum_ns_q[NSL_W:0] <= {1'b0, off_ns_q[NSL_W-1:0]} + {1'b0, add_ns_q[NSL_W-1:0]};
          stp_q             <= STP_NS_HI;
        end
        STP_NS_HI: begin
          sum_ns_q[NS_W:NSL_W] <= {1'b0, off_ns_q[NS_W-1:NSL_W]} + {1'b0, add_ns_q[NS_W-1:NSL_W]}
                                  + (NSH_W + 1)'(sum_ns_q[NSL_W]);
          stp_q <= STP_NORM_LO;
        end

        // less 10^9 where the sum reached it
        STP_NORM_LO: begin
          norm_lo_q <= {1'b0, sum_ns_q[NSL_W-1:0]} - (NSL_W + 1)'(NS_L);
          stp_q     <= STP_NORM_HI;
        end
        STP_NORM_HI: begin
          if (sum_ns_q[NS_W] || !norm_hi[NSH_W]) begin
            next_ns_q <= {norm_hi[NSH_W-1:0], norm_lo_q[NSL_W-1:0]};
            next_cy_q <= 1'b1;
          end else begin
            next_ns_q <= sum_ns_q[NS_W-1:0];
            next_cy_q <= 1'b0;
          end
          stp_q <= STP_SEC_LO;
        end

        // seconds
        STP_SEC_LO: begin
          stp_q <= STP_SEC_HI;
        end
        STP_SEC_HI: begin
          next_sec_q <= {sec_hi_q + SHALF_W'(sec_lo_q[SHALF_W]), sec_lo_q[SHALF_W-1:0]};
          stp_q      <= STP_WAIT;
        end

        // The PPS unit needs the tick grid of the new offset first. Its
        // search takes a fixed time, so the apply follows the request at a
        // fixed latency for both signs.
        STP_WAIT: begin
          if (pps_ready) begin
            stp_q <= STP_APPLY;
          end
        end

        STP_APPLY: begin
          old_ns_q  <= off_ns_q[NS_W-1:NSL_W];
          old_sec_q <= off_sec_q;
          off_ns_q  <= next_ns_q;
          off_sec_q <= next_sec_q;
          epoch_q   <= epoch_q + 1'b1;
          gap_q     <= 4'(GAP_CYCLES);
          stp_q     <= STP_GAP;
        end

        STP_GAP: begin
          gap_q <= gap_q - 1'b1;
          if (gap_q == 4'd1) begin
            stp_q <= STP_IDLE;
          end
        end

        default: stp_q <= STP_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Stepped time of day
  // ==========================================================================

  // Each sample carries whether it takes the current offset or the one
  // before it. At an apply every sample in flight moves to the old copy, so
  // the change lands between two samples.
  localparam int NRM_STAGES = 6;

  logic [    NRM_STAGES:1]             nrm_new_q;
  logic [    NRM_STAGES:1]             nrm_first_q;
  logic [    NRM_STAGES:1][  TB_W-1:0] nrm_tb_q;
  logic [    NRM_STAGES:1][FRAC_W-1:0] nrm_frac_q;
  logic [             4:1][ SEC_W-1:0] nrm_sec_q;
  logic [         NSL_W:0]             n1_lo_q;
  logic [       NSH_W-1:0]             n1_hi_q;
  logic [          NS_W:0]             n2_sum_q;
  logic [          NS_W:0]             n3_sum_q;
  logic [         NSL_W:0]             n3_lo_q;
  logic [        NS_W-1:0]             n4_ns_q;
  logic                                n4_cy_q;
  logic [        NS_W-1:0]             n5_ns_q;
  logic [       SHALF_W:0]             n5_sec_q;
  logic [        NS_W-1:0]             n6_ns_q;
  logic [       SEC_W-1:0]             n6_sec_q;
  logic [       NSL_W-1:0]             off_n1;
  logic [       NSH_W-1:0]             off_n2;
  logic [     SHALF_W-1:0]             off_s4;
  logic [        SQTR_W:0]             s5_lo_q;
  logic [SHALF_W-1:SQTR_W]             off_s5_q;
  logic [     SHALF_W-1:0]             s6_sum_q;
  logic [     SHALF_W-1:0]             s6_sum_one_q;
  logic [        SQTR_W:0]             u5_lo_q;
  logic [      SQTR_W-1:0]             u5_hi_q;
  logic [      SQTR_W-1:0]             u5_hi_one_q;
  logic [     SHALF_W-1:0]             off_s4_hi_q;
  logic [        SQTR_W:0]             u5_lo_one;
  logic [        SQTR_W:0]             n5_lo;
  logic                                n5_lo_cy;
  logic [         NSH_W:0]             n4_hi;

  assign off_n1 = off_ns_q[NSL_W-1:0];
  assign off_n2 = nrm_new_q[1] ? off_ns_q[NS_W-1:NSL_W] : old_ns_q;
  assign n4_hi = {1'b0, n3_sum_q[NS_W-1:NSL_W]} - (NSH_W + 1)'(NS_H) - (NSH_W + 1)'(n3_lo_q[NSL_W]);

  // The low quarter of the seconds is added a stage early, so the late
  // nanosecond carry only meets short chains.
  assign off_s4 = nrm_new_q[3] ? off_sec_q[SHALF_W-1:0] : old_sec_q[SHALF_W-1:0];

  assign u5_lo_one = {1'b0, u5_lo_q[SQTR_W-1:0]} + 1'b1;

  assign n5_lo = {1'b0, s5_lo_q[SQTR_W-1:0]} + (SQTR_W + 1)'(n4_cy_q);
  assign n5_lo_cy = s5_lo_q[SQTR_W] || n5_lo[SQTR_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nrm_new_q    <= '1;
      nrm_first_q  <= '0;
      nrm_tb_q     <= '0;
      nrm_frac_q   <= '0;
      nrm_sec_q    <= '0;
      n1_lo_q      <= '0;
      n1_hi_q      <= '0;
      n2_sum_q     <= '0;
      n3_sum_q     <= '0;
      n3_lo_q      <= '0;
      n4_ns_q      <= '0;
      n4_cy_q      <= 1'b0;
      n5_ns_q      <= '0;
      n5_sec_q     <= '0;
      n6_ns_q      <= '0;
      n6_sec_q     <= '0;
      s5_lo_q      <= '0;
      off_s5_q     <= '0;
      off_s4_hi_q  <= '0;
      u5_lo_q      <= '0;
      u5_hi_q      <= '0;
      u5_hi_one_q  <= '0;
      s6_sum_q     <= '0;
      s6_sum_one_q <= '0;
    end else begin
      nrm_new_q <= {apply ? '0 : nrm_new_q[NRM_STAGES-1:1], !apply};
      nrm_first_q <= {nrm_first_q[NRM_STAGES-1:1], (apply_d_q && real_q) || grid_d_q};
      nrm_tb_q <= {nrm_tb_q[NRM_STAGES-1:1], al_tb};
      nrm_frac_q <= {nrm_frac_q[NRM_STAGES-1:1], al_frac};
      nrm_sec_q <= {nrm_sec_q[3:1], al_sec};

      // unstepped plus offset, low then high
      n1_lo_q <= {1'b0, al_ns[NSL_W-1:0]} + {1'b0, off_n1};
      n1_hi_q <= al_ns[NS_W-1:NSL_W];
      n2_sum_q <= {
        {1'b0, n1_hi_q} + {1'b0, off_n2} + (NSH_W + 1)'(n1_lo_q[NSL_W]), n1_lo_q[NSL_W-1:0]
      };

      // less 10^9 where the sum reached it
      n3_sum_q <= n2_sum_q;
      n3_lo_q <= {1'b0, n2_sum_q[NSL_W-1:0]} - (NSL_W + 1)'(NS_L);
      if (n3_sum_q[NS_W] || !n4_hi[NSH_W]) begin
        n4_ns_q <= {n4_hi[NSH_W-1:0], n3_lo_q[NSL_W-1:0]};
        n4_cy_q <= 1'b1;
      end else begin
        n4_ns_q <= n3_sum_q[NS_W-1:0];
        n4_cy_q <= 1'b0;
      end

      // seconds plus offset and carry
      s5_lo_q <= {1'b0, nrm_sec_q[3][SQTR_W-1:0]} + {1'b0, off_s4[SQTR_W-1:0]};
      off_s5_q <= off_s4[SHALF_W-1:SQTR_W];
      // The upper half is summed by quarters two stages early, and the
      // carries below only select. Its offset is chosen a stage earlier
      // still. That gives the same copy because an apply moves every sample
      // in flight to the old copy, and two applies are more than GAP_CYCLES
      // apart.
      off_s4_hi_q <= nrm_new_q[2] ? off_sec_q[SEC_W-1:SHALF_W] : old_sec_q[SEC_W-1:SHALF_W];
      u5_lo_q <= {1'b0, nrm_sec_q[3][SHALF_W+SQTR_W-1:SHALF_W]} + {1'b0, off_s4_hi_q[SQTR_W-1:0]};
      u5_hi_q <= nrm_sec_q[3][SEC_W-1:SHALF_W+SQTR_W] + off_s4_hi_q[SHALF_W-1:SQTR_W];
      u5_hi_one_q <= nrm_sec_q[3][SEC_W-1:SHALF_W+SQTR_W] + off_s4_hi_q[SHALF_W-1:SQTR_W] + 1'b1;
      s6_sum_q <= {u5_lo_q[SQTR_W] ? u5_hi_one_q : u5_hi_q, u5_lo_q[SQTR_W-1:0]};
      s6_sum_one_q <= {
        (u5_lo_q[SQTR_W] || u5_lo_one[SQTR_W]) ? u5_hi_one_q : u5_hi_q, u5_lo_one[SQTR_W-1:0]
      };
      n5_ns_q <= n4_ns_q;
      n5_sec_q <= {
        {1'b0, nrm_sec_q[4][SHALF_W-1:SQTR_W]} + {1'b0, off_s5_q} + (SHALF_W - SQTR_W + 1)'(n5_lo_cy),
        n5_lo[SQTR_W-1:0]
      };
      n6_ns_q <= n5_ns_q;
      n6_sec_q <= {n5_sec_q[SHALF_W] ? s6_sum_one_q : s6_sum_q, n5_sec_q[SHALF_W-1:0]};
    end
  end

  // ==========================================================================
  // Early time and PPS
  // ==========================================================================

  tod_t       early;
  logic       early_restart;
  logic [3:0] fill_q;

  assign early.tb    = nrm_tb_q[NRM_STAGES];
  assign early.sec   = n6_sec_q;
  assign early.ns    = n6_ns_q;
  assign early.frac  = nrm_frac_q[NRM_STAGES];
  assign early.epoch = nrm_new_q[NRM_STAGES] ? epoch_q : epoch_q - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
    end else begin
      if (fill_q != '1) begin
        fill_q <= fill_q + 1'b1;
      end
    end
  end

  // samples that still hold reset values, which the PPS search replaces
  assign early_restart = (fill_q != '1);

  mtsu_tod_pps #(
      .LEAD    (PPS_LEAD),
      .NS_RESET(NS_RESET)
  ) u_pps (
      .clk       (clk),
      .rst_n     (rst_n),
      .period    (cfg_q.period),
      .width     (cfg_q.pps_width),
      .delay_step(cfg_q.delay_step),
      .ns        (early.ns),
      .frac      (early.frac),
      .tb        (early.tb),
      .restart   (early_restart),
      .new_grid  (nrm_first_q[NRM_STAGES]),
      .step_start(step_valid),
      .step_ns   (step.ns),
      .step_neg  (step.neg),
      .step_ready(pps_ready),
      .step_apply(apply && real_q),
      .grid_ready(grid_ready),
      .pps_out   (pps_out),
      .pps_code  (pps_code)
  );

  // ==========================================================================
  // Published bus
  // ==========================================================================

  tod_t [PPS_LEAD-1:0] pub_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pub_q <= '0;
    end else begin
      pub_q <= {pub_q[PPS_LEAD-2:0], early};
    end
  end

  assign tod = pub_q[PPS_LEAD-1];

  // bits the published bus does not carry
  logic unused_bits;
  assign unused_bits = ^{
    f1_q[FHI_W-FRAC_W-1:0], rhi_q[RATE_W-FLO_W-1:RATE_W-FLO_W-1], cs0_q, nrm_sec_q[4][SEC_W-1:SHALF_W]
  };

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_rate_limits :
  assert property (@(posedge clk) disable iff (!rst_n) rate_vld_q[3] && $past(
      rate_vld_q[3]
  ) |-> rate_q <= $past(
      hi_c3_q
  ) && rate_q >= $past(
      lo_c3_q
  ));

  a_ns_range :
  assert property (@(posedge clk) disable iff (!rst_n) tod.ns < NS_PER_SEC);

  a_offset_range :
  assert property (@(posedge clk) disable iff (!rst_n) off_ns_q < NS_PER_SEC);

  a_step_ns_range :
  assert property (@(posedge clk) disable iff (!rst_n) step_valid |-> step.ns < NS_PER_SEC);

  a_step_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    step_valid && pend_step_q |-> stp_q == STP_IDLE);

  a_grid_apart :
  assert property (@(posedge clk) disable iff (!rst_n) grid_d_q |-> !(apply_d_q && real_q));

  a_epoch_step :
  assert property (@(posedge clk) disable iff (!rst_n) tod.epoch != $past(
      tod.epoch
  ) |-> tod.epoch == $past(
      tod.epoch
  ) + 1'b1);

  a_tb_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      tod.tb
  ) != '0 |-> tod.tb != $past(
      tod.tb
  ) && tod.tb - $past(
      tod.tb
  ) <= (TB_W'(16) << TB_FRAC_W));

  a_tod_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) tod.epoch == $past(
      tod.epoch
  ) && tod.sec == $past(
      tod.sec
  ) |-> {tod.ns, tod.frac} >= $past(
      {tod.ns, tod.frac}
  ));

  a_sec_carry :
  assert property (@(posedge clk) disable iff (!rst_n) tod.epoch == $past(
      tod.epoch
  ) |-> tod.sec == $past(
      tod.sec
  ) || tod.sec == $past(
      tod.sec
  ) + 1'b1);

  // Time never runs backward or beyond the rate limit except at a commanded
  // step. Within an epoch the time of day advances exactly with the time
  // base, and the time base advances by a rate within the nominal rate plus
  // or minus the limit of the configuration BOUND_DELAY cycles earlier. The
  // truncation to 16 fraction bits allows one count above the upper bound.
  localparam int BOUND_DELAY = 32;
  localparam int TRUNC_SHIFT = RATE_FRAC_W - TB_FRAC_W;
  localparam logic [RATE_W:0] BOUND_LO_RESET =
      {1'b0, TOD_CFG_DEFAULT.nominal} - (RATE_W + 1)'(TOD_CFG_DEFAULT.rate_limit);
  localparam logic [RATE_W:0] BOUND_HI_RESET =
      {1'b0, TOD_CFG_DEFAULT.nominal} + (RATE_W + 1)'(TOD_CFG_DEFAULT.rate_limit);

  tod_t                                  tod_prev_q;
  logic        [BOUND_DELAY:1][RATE_W:0] bound_lo_q;
  logic        [BOUND_DELAY:1][RATE_W:0] bound_hi_q;
  int unsigned                           step_reqs_q;
  int unsigned                           epochs_q;
  logic        [     TB_W-1:0]           tb_advance;
  logic signed [         63:0]           ns_advance;
  logic signed [         63:0]           tod_advance;
  logic        [     RATE_W:0]           bound_lo;
  logic        [     RATE_W:0]           bound_hi;
  logic        [     TB_W-1:0]           advance_min;
  logic        [     TB_W-1:0]           advance_max;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tod_prev_q <= '0;
      bound_lo_q <= {BOUND_DELAY{BOUND_LO_RESET}};
      bound_hi_q <= {BOUND_DELAY{BOUND_HI_RESET}};
      step_reqs_q <= 0;
      epochs_q <= 0;
    end else begin
      tod_prev_q <= tod;
      bound_lo_q <= {bound_lo_q[BOUND_DELAY-1:1], bound_lo};
      bound_hi_q <= {bound_hi_q[BOUND_DELAY-1:1], bound_hi};
      if (step_valid || zstep_req) begin
        step_reqs_q <= step_reqs_q + 1;
      end
      if (tod.epoch != tod_prev_q.epoch) begin
        epochs_q <= epochs_q + 1;
      end
    end
  end

  assign bound_lo = {1'b0, cfg_q.nominal} - (RATE_W + 1)'(cfg_q.rate_limit);
  assign bound_hi = {1'b0, cfg_q.nominal} + (RATE_W + 1)'(cfg_q.rate_limit);
  assign tb_advance = tod.tb - tod_prev_q.tb;
  assign ns_advance = (64'(tod.sec) - 64'(tod_prev_q.sec)) * 64'(NS_PER_SEC) + 64'(tod.ns)
                      - 64'(tod_prev_q.ns);
  assign tod_advance = (ns_advance <<< TB_FRAC_W) + 64'(tod.frac) - 64'(tod_prev_q.frac);
  assign advance_min = TB_W'(bound_lo_q[BOUND_DELAY] >> TRUNC_SHIFT);
  assign advance_max = TB_W'(bound_hi_q[BOUND_DELAY] >> TRUNC_SHIFT) + 1'b1;

  a_tod_follows_tb :
  assert property (@(posedge clk) disable iff (!rst_n)
    tod_prev_q.tb != '0 && tod.epoch == tod_prev_q.epoch |-> tod_advance == signed'(tb_advance));

  a_tb_rate_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    tod_prev_q.tb != '0 |-> tb_advance >= advance_min && tb_advance <= advance_max);

  a_epoch_commanded :
  assert property (@(posedge clk) disable iff (!rst_n) epochs_q <= step_reqs_q);
`endif

endmodule
