// ============================================================================
// mtsu_tod_pps.sv : PPS output and delay-line code
// ============================================================================

module mtsu_tod_pps
  import mtsu_pkg::*;
#(
    parameter int LEAD = 16
) (
    input logic clk,
    input logic rst_n,

    input logic [NS_W-1:0] period,
    input logic [NS_W-1:0] width,
    input logic [    15:0] delay_step,

    input logic [  NS_W-1:0] ns,
    input logic [FRAC_W-1:0] frac,
    input logic [  TB_W-1:0] tb,
    input logic              wrap,
    input logic              stepped,

    output logic       pps_out,
    output logic [7:0] pps_code
);

  // ==========================================================================
  // Formats
  // ==========================================================================

  localparam int LO_W = 16;
  localparam int HI_W = NS_W - LO_W;
  localparam int DHI_W = NS_W + 1 - LO_W;
  localparam int ELAP_W = 32;
  localparam int EHALF_W = ELAP_W / 2;
  localparam int REM_W = 24;
  localparam int DREM_W = 20;
  localparam int DIV_W = 5;
  localparam int DLY_CODE_W = 8;

  // the rise and the fall are decided three cycles after their sample
  localparam int DETECT = 3;
  localparam int RISE_AT = LEAD - DETECT - 2;

  // cycles for the compare pipeline to use a new tick
  localparam int SETTLE = 3;

  // one-hot, which keeps the state decode off the division path
  typedef enum logic [9:0] {
    PPS_START   = 10'b0000000001,
    PPS_DIV_LO  = 10'b0000000010,
    PPS_DIV_HI  = 10'b0000000100,
    PPS_GAP_LO  = 10'b0000001000,
    PPS_GAP_HI  = 10'b0000010000,
    PPS_TICK_LO = 10'b0000100000,
    PPS_TICK_HI = 10'b0001000000,
    PPS_ARMED   = 10'b0010000000,
    PPS_ADV_LO  = 10'b0100000000,
    PPS_ADV_HI  = 10'b1000000000
  } pps_state_e;

  // ==========================================================================
  // Tick compare
  // ==========================================================================

  logic [  NS_W-1:0] tick_q;
  logic [       1:0] fresh_q;
  logic [    LO_W:0] cmp_lo_q;
  logic [  HI_W-1:0] cmp_ns_hi_q;
  logic [       7:0] cmp_d8_q;
  logic [FRAC_W-1:0] cmp_frac_q;
  logic [       2:1] cmp_wrap_q;
  logic [       2:1] cmp_step_q;
  logic [ELAP_W-1:0] cmp_tb_q;
  logic              ge_q;
  logic              ge_prev_q;
  logic [DREM_W-1:0] rem_q;
  logic [DREM_W-1:0] rem_prev_q;
  logic [ELAP_W-1:0] tb_prev_q;
  logic [ELAP_W-1:0] tb2_q;
  logic [    HI_W:0] cmp_hi;

  assign cmp_hi = {1'b0, cmp_ns_hi_q} - {1'b0, tick_q[NS_W-1:LO_W]} - (HI_W + 1)'(cmp_lo_q[LO_W]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_lo_q    <= '0;
      cmp_ns_hi_q <= '0;
      cmp_d8_q    <= '0;
      cmp_frac_q  <= '0;
      cmp_wrap_q  <= '0;
      cmp_step_q  <= '0;
      cmp_tb_q    <= '0;
      ge_q        <= 1'b0;
      ge_prev_q   <= 1'b0;
      rem_q       <= '0;
      rem_prev_q  <= '0;
      tb_prev_q   <= '0;
      tb2_q       <= '0;
    end else begin
      // ns against the tick, low half
      cmp_lo_q    <= {1'b0, ns[LO_W-1:0]} - {1'b0, tick_q[LO_W-1:0]};
      cmp_ns_hi_q <= ns[NS_W-1:LO_W];
      cmp_d8_q    <= tick_q[7:0] - ns[7:0];
      cmp_frac_q  <= frac;
      cmp_wrap_q  <= {cmp_wrap_q[1], wrap};
      cmp_step_q  <= {cmp_step_q[1], stepped};
      cmp_tb_q    <= tb[TB_FRAC_W+ELAP_W-1:TB_FRAC_W];

      // high half and the rest of the interval
      ge_q        <= !cmp_hi[HI_W];
      ge_prev_q   <= ge_q;
      rem_q       <= DREM_W'({cmp_d8_q, 16'h0000} - REM_W'(cmp_frac_q));
      rem_prev_q  <= rem_q;
      tb2_q       <= cmp_tb_q;
      tb_prev_q   <= tb2_q;
    end
  end

  // ==========================================================================
  // Tick search
  // ==========================================================================

  // The next tick after a step is the snapshot less its remainder modulo the
  // period, plus the period. The remainder comes from a restoring division,
  // one bit every two cycles.
  pps_state_e             state_q;
  logic       [ NS_W-1:0] snap_q;
  logic       [ NS_W-1:0] shift_q;
  logic       [ NS_W-1:0] part_q;
  logic       [   LO_W:0] div_lo_q;
  logic       [DIV_W-1:0] bit_q;
  logic       [   LO_W:0] add_lo_q;
  logic       [ NS_W-1:0] gap_val_q;
  logic                   fire;
  logic                   missed;
  logic                   restart;
  logic       [   NS_W:0] part_sh;
  logic       [  DHI_W:0] div_hi;
  logic                   searching;
  logic       [   HI_W:0] add_hi;

  assign part_sh = {part_q, shift_q[NS_W-1]};
  assign div_hi  = {1'b0, part_sh[NS_W:LO_W]} - (DHI_W + 1)'(period[NS_W-1:LO_W])
                   - (DHI_W + 1)'(div_lo_q[LO_W]);
  assign add_hi  = {1'b0, gap_val_q[NS_W-1:LO_W]} + {1'b0, tick_q[NS_W-1:LO_W]}
                   + (HI_W + 1)'(add_lo_q[LO_W]);

  assign searching = (state_q != PPS_START) && (state_q != PPS_ARMED)
                     && (state_q != PPS_ADV_LO) && (state_q != PPS_ADV_HI);
  assign restart = (state_q != PPS_START) && (stepped || (searching && wrap));
  assign fire    = (state_q == PPS_ARMED) && (fresh_q == '0) && !ge_prev_q
                   && (ge_q || cmp_wrap_q[2]) && !cmp_step_q[2];
  assign missed = (state_q == PPS_ARMED) && (fresh_q == 2'd1) && ge_q && !cmp_wrap_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= PPS_START;
      snap_q    <= '0;
      div_lo_q  <= '0;
      bit_q     <= '0;
      add_lo_q  <= '0;
      gap_val_q <= '0;
      tick_q    <= NS_PER_SEC;
      fresh_q   <= '0;
    end else begin
      if (fresh_q != '0) begin
        fresh_q <= fresh_q - 1'b1;
      end

      if (restart) begin
        state_q <= PPS_START;
      end else begin
        unique case (state_q)
          PPS_START: begin
            snap_q  <= ns;
            bit_q   <= DIV_W'(NS_W - 1);
            state_q <= PPS_DIV_LO;
          end

          // remainder of the snapshot
          PPS_DIV_LO: begin
            div_lo_q <= {1'b0, part_sh[LO_W-1:0]} - {1'b0, period[LO_W-1:0]};
            state_q  <= PPS_DIV_HI;
          end
          PPS_DIV_HI: begin
            if (bit_q == '0) begin
              state_q <= PPS_GAP_LO;
            end else begin
              bit_q   <= bit_q - 1'b1;
              state_q <= PPS_DIV_LO;
            end
          end

          // period less remainder
          PPS_GAP_LO: begin
            add_lo_q <= {1'b0, period[LO_W-1:0]} - {1'b0, part_q[LO_W-1:0]};
            state_q  <= PPS_GAP_HI;
          end
          PPS_GAP_HI: begin
            gap_val_q <= {
              period[NS_W-1:LO_W] - part_q[NS_W-1:LO_W] - HI_W'(add_lo_q[LO_W]), add_lo_q[LO_W-1:0]
            };
            tick_q <= snap_q;
            state_q <= PPS_TICK_LO;
          end

          // snapshot plus that gap
          PPS_TICK_LO: begin
            add_lo_q <= {1'b0, gap_val_q[LO_W-1:0]} + {1'b0, tick_q[LO_W-1:0]};
            state_q  <= PPS_TICK_HI;
          end
          PPS_TICK_HI: begin
            tick_q  <= {add_hi[HI_W-1:0], add_lo_q[LO_W-1:0]};
            fresh_q <= 2'(SETTLE);
            state_q <= PPS_ARMED;
          end

          // A tick passed during the search is skipped.
          PPS_ARMED: begin
            if (cmp_wrap_q[2] && fresh_q != '0) begin
              state_q <= PPS_START;
            end else if (fire || missed) begin
              gap_val_q <= period;
              state_q   <= PPS_ADV_LO;
            end
          end

          // next tick, or the first of the next second
          PPS_ADV_LO: begin
            if (tick_q == NS_PER_SEC) begin
              add_lo_q <= {1'b0, gap_val_q[LO_W-1:0]};
              tick_q   <= '0;
            end else begin
              add_lo_q <= {1'b0, gap_val_q[LO_W-1:0]} + {1'b0, tick_q[LO_W-1:0]};
            end
            state_q <= PPS_ADV_HI;
          end
          PPS_ADV_HI: begin
            tick_q  <= {add_hi[HI_W-1:0], add_lo_q[LO_W-1:0]};
            fresh_q <= 2'(SETTLE);
            state_q <= PPS_ARMED;
          end

          default: state_q <= PPS_START;
        endcase
      end
    end
  end

  // Division registers are written outside the restart gating. A restart
  // always passes through PPS_START, which reloads them before use.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_q <= '0;
      part_q  <= '0;
    end else if ((state_q & PPS_START) != '0) begin
      shift_q <= ns;
      part_q  <= '0;
    end else if ((state_q & PPS_DIV_HI) != '0) begin
      shift_q <= shift_q << 1;
      part_q  <= div_hi[DHI_W] ? part_sh[NS_W-1:0] : {div_hi[HI_W-1:0], div_lo_q[LO_W-1:0]};
    end
  end

  // ==========================================================================
  // Delay-line code
  // ==========================================================================

  // floor(rem / delay_step) by shift and subtract, quotient bits shifted in
  // from the top. A first test against delay_step x 256 saturates the code.
  logic [    DREM_W-1:0] div_rem_q;
  logic [     REM_W-1:0] step_sh_q;
  logic [DLY_CODE_W-1:0] code_q;
  logic [           3:0] code_bit_q;
  logic                  code_busy_q;
  logic [      DREM_W:0] code_diff;
  logic                  code_ge;

  // the rest of the interval is under 16 ns, so a wider shifted step never fits
  assign code_diff = {1'b0, div_rem_q} - {1'b0, step_sh_q[DREM_W-1:0]};
  assign code_ge   = !code_diff[DREM_W] && (step_sh_q[REM_W-1:DREM_W] == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_rem_q   <= '0;
      step_sh_q   <= '0;
      code_q      <= '0;
      code_bit_q  <= '0;
      code_busy_q <= 1'b0;
    end else if (fire) begin
      div_rem_q   <= rem_prev_q;
      step_sh_q   <= REM_W'(delay_step) << DLY_CODE_W;
      code_q      <= '0;
      code_bit_q  <= 4'(DLY_CODE_W);
      code_busy_q <= 1'b1;
    end else if (code_busy_q) begin
      step_sh_q  <= step_sh_q >> 1;
      code_bit_q <= code_bit_q - 1'b1;
      if (code_bit_q == 4'(DLY_CODE_W)) begin
        if (code_ge) begin
          code_q      <= '1;
          code_busy_q <= 1'b0;
        end
      end else begin
        code_q <= {code_q[DLY_CODE_W-2:0], code_ge};
        if (code_ge) begin
          div_rem_q <= code_diff[DREM_W-1:0];
        end
        if (code_bit_q == '0) begin
          code_busy_q <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Pulse width
  // ==========================================================================

  // The fall is the first sample whose time base reaches the rise sample's
  // time base plus the width. The target takes a few cycles, and samples
  // before it is ready are not compared, which sets the shortest pulse.
  logic               fire_q;
  logic [ ELAP_W-1:0] rise_tb_q;
  logic [  EHALF_W:0] tgt_lo_q;
  logic [ ELAP_W-1:0] tgt_q;
  logic [        2:0] tgt_wait_q;
  logic               high_q;
  logic [  EHALF_W:0] el_lo_q;
  logic [EHALF_W-1:0] el_hi_tb_q;
  logic               el_ok_q;
  logic               fall_q;
  logic [  EHALF_W:0] el_hi;


  assign el_hi = {1'b0, el_hi_tb_q} - {1'b0, tgt_q[ELAP_W-1:EHALF_W]} - (EHALF_W + 1)'(el_lo_q[EHALF_W]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fire_q     <= 1'b0;
      rise_tb_q  <= '0;
      tgt_lo_q   <= '0;
      tgt_q      <= '0;
      tgt_wait_q <= '0;
      high_q     <= 1'b0;
      el_lo_q    <= '0;
      el_hi_tb_q <= '0;
      el_ok_q    <= 1'b0;
      fall_q     <= 1'b0;
    end else begin
      // target, low half then high half, settled two cycles after the rise
      fire_q <= fire;
      tgt_lo_q <= {1'b0, rise_tb_q[EHALF_W-1:0]} + {1'b0, width[EHALF_W-1:0]};
      tgt_q <= {
        rise_tb_q[ELAP_W-1:EHALF_W] + EHALF_W'(width[NS_W-1:EHALF_W]) + EHALF_W'(tgt_lo_q[EHALF_W]),
        tgt_lo_q[EHALF_W-1:0]
      };
      if (fire) begin
        rise_tb_q <= tb_prev_q;
        high_q    <= 1'b1;
      end else if (tgt_wait_q == '0 && fall_q) begin
        high_q <= 1'b0;
      end
      if (fire_q) begin
        tgt_wait_q <= '1;
      end else if (tgt_wait_q != '0) begin
        tgt_wait_q <= tgt_wait_q - 1'b1;
      end

      // time base against the target
      el_lo_q    <= {1'b0, cmp_tb_q[EHALF_W-1:0]} - {1'b0, tgt_q[EHALF_W-1:0]};
      el_hi_tb_q <= cmp_tb_q[ELAP_W-1:EHALF_W];
      el_ok_q    <= high_q && (tgt_wait_q == '0) && !fire && !fire_q;
      fall_q     <= el_ok_q && !el_hi[EHALF_W-1] && !fire;
    end
  end

  // ==========================================================================
  // Output alignment
  // ==========================================================================

  logic [     RISE_AT:0] rise_sr_q;
  logic [     RISE_AT:0] fall_sr_q;
  logic                  pps_q;
  logic [DLY_CODE_W-1:0] pps_code_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rise_sr_q  <= '0;
      fall_sr_q  <= '0;
      pps_q      <= 1'b0;
      pps_code_q <= '0;
    end else begin
      rise_sr_q <= {rise_sr_q[RISE_AT-1:0], fire};
      fall_sr_q <= {fall_sr_q[RISE_AT-1:0], fall_q && high_q};
      if (rise_sr_q[RISE_AT]) begin
        pps_q      <= 1'b1;
        pps_code_q <= code_q;
      end else if (fall_sr_q[RISE_AT]) begin
        pps_q <= 1'b0;
      end
    end
  end

  assign pps_out  = pps_q;
  assign pps_code = pps_code_q;

  // time-base bits outside the compared window, and carries that cannot occur
  logic unused_bits;
  assign unused_bits = ^{tb[TB_W-1:TB_FRAC_W+ELAP_W], tb[TB_FRAC_W-1:0], add_hi[HI_W],
                         div_hi[DHI_W-1:HI_W]};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (RISE_AT >= DLY_CODE_W + 1)
    else $fatal(1, "PPS lead too short for the code divider");
  end

  a_code_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rise_sr_q[RISE_AT] |-> !code_busy_q);

  a_tick_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == PPS_ARMED |-> tick_q <= NS_PER_SEC && tick_q != '0);

  a_period_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) period != '0);

`endif

endmodule
