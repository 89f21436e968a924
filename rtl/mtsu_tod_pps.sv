// ============================================================================
// mtsu_tod_pps.sv : PPS output and delay-line code
// ============================================================================

module mtsu_tod_pps
  import mtsu_pkg::*;
#(
    parameter int              LEAD     = 16,
    parameter logic [NS_W-1:0] NS_RESET = '0
) (
    input logic clk,
    input logic rst_n,

    input logic [NS_W-1:0] period,
    input logic [NS_W-1:0] width,
    input logic [    15:0] delay_step,

    input logic [  NS_W-1:0] ns,
    input logic [FRAC_W-1:0] frac,
    input logic [  TB_W-1:0] tb,
    input logic              restart,
    input logic              new_grid,

    input  logic            step_start,
    input  logic [NS_W-1:0] step_ns,
    input  logic            step_neg,
    output logic            step_ready,
    input  logic            step_apply,
    output logic            grid_ready,

    output logic       pps_out,
    output logic [7:0] pps_code
);

  // ==========================================================================
  // Formats
  // ==========================================================================

  localparam int LO_W = 16;
  localparam int ELAP_W = 32;
  localparam int HI_W = ELAP_W - LO_W - 1;
  localparam int REM_W = 24;
  localparam int DREM_W = 20;
  localparam int DIV_W = 5;
  localparam int MOVED_W = NS_W + 1;
  localparam int DLY_CODE_W = 8;
  localparam int GRIDS = 2;

  // the rise and the fall are decided three cycles after their sample
  localparam int DETECT = 3;
  localparam int RISE_AT = LEAD - DETECT - 2;

  // cycles before a compare sees a rewritten tick
  localparam int SETTLE = 2;

  typedef enum logic [5:0] {
    PPS_IDLE    = 6'b000001,
    PPS_DIV     = 6'b000010,
    PPS_LOAD_LO = 6'b000100,
    PPS_LOAD_HI = 6'b001000,
    PPS_LOAD    = 6'b010000,
    PPS_READY   = 6'b100000
  } pps_state_e;

  // Carry-select add of two 32-bit values, so that one add fits a cycle. The
  // upper half is formed for both carries of the lower half.
  function automatic logic [31:0] add_split(input logic [31:0] a, input logic [31:0] b,
                                            input logic carry_in);
    logic [16:0] low;
    logic [15:0] high_zero;
    logic [15:0] high_one;
    low       = {1'b0, a[15:0]} + {1'b0, b[15:0]} + 17'(carry_in);
    high_zero = a[31:16] + b[31:16];
    high_one  = a[31:16] + b[31:16] + 16'd1;
    return {low[16] ? high_one : high_zero, low[15:0]};
  endfunction

  // ==========================================================================
  // Sample window
  // ==========================================================================

  // Ticks are held on the time base, which a step never moves. Each grid is
  // the ticks of one time-of-day offset, and every sample is tagged with the
  // grid of the offset it carries.
  logic [ELAP_W-1:0] elap;
  logic              cur_q;
  logic              tag;

  assign elap = tb[TB_FRAC_W+ELAP_W-1:TB_FRAC_W];
  assign tag  = new_grid ? !cur_q : cur_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_q <= 1'b0;
    end else begin
      cur_q <= tag;
    end
  end

  // ==========================================================================
  // Tick grids
  // ==========================================================================

  logic       [ GRIDS-1:0][ELAP_W-1:0] tick_q;
  logic       [ GRIDS-1:0][ELAP_W-1:0] tick_next_q;
  logic       [ GRIDS-1:0][  NS_W-1:0] grid_per_q;
  logic       [ GRIDS-1:0]             grid_ok_q;
  logic       [  NS_W-1:0]             per_q;
  logic       [ GRIDS-1:0]             adv;
  logic       [ GRIDS-1:0]             reach;
  logic       [ GRIDS-1:0]             ge;
  logic       [ GRIDS-1:0]             ge_prev;
  logic       [ GRIDS-1:0][       7:0] gap8;
  logic       [ GRIDS-1:0]             load;
  logic       [ELAP_W-1:0]             load_val_q;
  pps_state_e                          state_q;

  for (genvar g = 0; g < GRIDS; g++) begin : g_grid
    logic [LO_W:0] cmp_lo_q;
    logic [HI_W:0] cmp_tb_hi_q;
    logic [HI_W:0] tick_hi_q;
    logic [   7:0] cmp_d8_q;
    logic [   1:0] chg_q;
    logic          wr_q;
    logic [LO_W:0] tick_low_q;
    logic [   1:0] settle_q;
    logic          ge_q;
    logic          ge_prev_q;
    logic [HI_W:0] cmp_hi;

    assign cmp_hi = cmp_tb_hi_q - tick_hi_q - (HI_W + 1)'(cmp_lo_q[LO_W]);

    // time base against the tick, low half then high half
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cmp_lo_q    <= '0;
        cmp_tb_hi_q <= '0;
        tick_hi_q   <= '0;
        cmp_d8_q    <= '0;
        chg_q       <= '0;
        ge_q        <= 1'b0;
        ge_prev_q   <= 1'b0;
      end else begin
        cmp_lo_q    <= {1'b0, elap[LO_W-1:0]} - {1'b0, tick_q[g][LO_W-1:0]};
        tick_hi_q   <= tick_q[g][ELAP_W-1:LO_W];
        cmp_d8_q    <= tick_q[g][7:0] - elap[7:0];
        chg_q       <= {chg_q[0], wr_q};
        cmp_tb_hi_q <= elap[ELAP_W-1:LO_W];
        ge_q        <= !cmp_hi[HI_W];
        ge_prev_q   <= ge_q;
      end
    end

    // A grid moves on by one period whenever the time base has reached its
    // tick, whether or not a sample of its own offset saw the crossing. A
    // freshly loaded grid catches up the same way.
    assign ge[g]      = ge_q;
    assign ge_prev[g] = ge_prev_q;
    assign gap8[g]    = cmp_d8_q;
    assign adv[g]     = ge_q && (settle_q == '0);
    assign reach[g]   = adv[g] && !ge_prev_q && !chg_q[1];

    // each grid keeps the period of the search that loaded it
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        tick_q[g]      <= '0;
        tick_low_q     <= '0;
        tick_next_q[g] <= '0;
        grid_per_q[g]  <= '0;
        grid_ok_q[g]   <= 1'b0;
        wr_q           <= 1'b0;
        settle_q       <= 2'(SETTLE);
      end else begin
        // The sum takes two cycles. A rewritten tick waits SETTLE cycles
        // before it can move on, so the sum is ready by then.
        tick_low_q <= {1'b0, tick_q[g][LO_W-1:0]} + {1'b0, grid_per_q[g][LO_W-1:0]};
        tick_next_q[g] <= {
          tick_q[g][ELAP_W-1:LO_W] + (ELAP_W - LO_W)'(grid_per_q[g][NS_W-1:LO_W]) +
              (ELAP_W - LO_W)'(tick_low_q[LO_W]),
          tick_low_q[LO_W-1:0]
        };
        wr_q <= load[g] || adv[g];
        if (load[g]) begin
          tick_q[g]     <= load_val_q;
          grid_per_q[g] <= per_q;
          grid_ok_q[g]  <= 1'b1;
          settle_q      <= 2'(SETTLE);
        end else if (adv[g]) begin
          tick_q[g] <= tick_next_q[g];
          settle_q  <= 2'(SETTLE);
        end else if (settle_q != '0) begin
          settle_q <= settle_q - 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Grid search
  // ==========================================================================

  // A grid is found from one sample: the next tick lies the period less the
  // remainder of its nanoseconds past its time base. For a step the sample
  // is first moved by the step, and the other grid is loaded before the
  // sequencer applies it. A search for a period change loads the other grid
  // in the same way and has it switched in at the point a step would be.
  // A step takes over a search that is not for a step, so its latency holds
  // from the release of the reset on.
  logic               step_pend_q;
  logic [ ELAP_W-1:0] step_add_q;
  logic               step_neg_q;
  logic [MOVED_W-1:0] snap_ns_q;
  logic [ ELAP_W-1:0] snap_elap_q;
  logic [ ELAP_W-1:0] div_sub_q;
  logic [     LO_W:0] snap_low_q;
  logic [ ELAP_W-1:0] snap_tb_q;
  logic [ ELAP_W-1:0] snap_end_q;
  logic               for_step_q;
  logic [   NS_W-1:0] shift_q;
  logic [   NS_W-1:0] part_q;
  logic [  DIV_W-1:0] bit_q;
  logic [     LO_W:0] load_low_q;
  logic               take_step;
  logic               take_grid;
  logic               take;
  logic [   NS_W-1:0] sample_ns;
  logic [MOVED_W-1:0] sample_up;
  logic [ ELAP_W-1:0] moved;
  logic [MOVED_W-1:0] moved_ns;
  logic [     NS_W:0] part_sh;
  logic [ ELAP_W-1:0] div_diff;

  // A search for a new period waits for the search of a step in progress
  assign take_step = step_pend_q && !for_step_q;
  assign take_grid = !step_pend_q && !for_step_q && (period != per_q);
  assign take      = take_step || take_grid;

  // A negative step subtracts its nanoseconds from the sample plus 10^9.
  // The period divides 10^9, so the remainder is that of the moved time and
  // no wrap into the second is needed. The moved value stays below 2 x 10^9.
  // Until the pipeline has filled, the reset values stand in, which are a
  // true sample of the first epoch at time base zero.
  assign sample_ns = restart ? NS_RESET : ns;
  assign sample_up = MOVED_W'(sample_ns) + MOVED_W'(NS_PER_SEC);
  assign moved     = add_split(ELAP_W'(snap_ns_q), step_add_q, step_neg_q);
  assign moved_ns  = moved[MOVED_W-1:0];

  // remainder step, and the tick after the sample
  assign part_sh   = {part_q, shift_q[NS_W-1]};
  assign div_diff  = add_split(ELAP_W'(part_sh), div_sub_q, 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= PPS_IDLE;
      step_pend_q <= 1'b0;
      step_add_q  <= '0;
      step_neg_q  <= 1'b0;
      snap_ns_q   <= MOVED_W'(NS_RESET);
      snap_elap_q <= '0;
      per_q       <= '0;
      div_sub_q   <= '0;
      snap_low_q  <= '0;
      snap_tb_q   <= '0;
      snap_end_q  <= '0;
      for_step_q  <= 1'b0;
      shift_q     <= '0;
      part_q      <= '0;
      bit_q       <= '0;
      load_low_q  <= '0;
      load_val_q  <= '0;
    end else begin
      if (step_start) begin
        step_pend_q <= 1'b1;
        step_add_q  <= step_neg ? ~ELAP_W'(step_ns) : ELAP_W'(step_ns);
        step_neg_q  <= step_neg;
      end else if (take_step) begin
        step_pend_q <= 1'b0;
        step_add_q  <= '0;
        step_neg_q  <= 1'b0;
      end

      // A step takes the sample of the cycle of its request, from local
      // copies that keep the moved sum off the fanout of the sample bus.
      snap_ns_q <= (step_start && step_neg) ? sample_up : MOVED_W'(sample_ns);
      snap_elap_q <= restart ? '0 : elap;

      // sample time base plus one period, settled long before the remainder
      snap_low_q <= {1'b0, snap_tb_q[LO_W-1:0]} + {1'b0, per_q[LO_W-1:0]};
      snap_end_q <= {
        snap_tb_q[ELAP_W-1:LO_W] + (ELAP_W - LO_W)'(per_q[NS_W-1:LO_W]) +
            (ELAP_W - LO_W)'(snap_low_q[LO_W]),
        snap_low_q[LO_W-1:0]
      };

      // A step stays in progress until its first sample, so that a search
      // for a new period starts from the stepped time.
      if (new_grid && state_q == PPS_IDLE) begin
        for_step_q <= 1'b0;
      end

      // The period is taken once, and the divider keeps its own copy off
      // the fanout of the register. The top bit is taken as it is, which
      // holds for a period of two or more.
      if (take) begin
        per_q      <= period;
        div_sub_q  <= ~ELAP_W'(period);
        snap_tb_q  <= snap_elap_q;
        for_step_q <= take_step;
        shift_q    <= moved_ns[NS_W-1:0];
        part_q     <= NS_W'(moved_ns[NS_W]);
        bit_q      <= DIV_W'(NS_W - 1);
        state_q    <= PPS_DIV;
      end else begin
        unique case (state_q)
          PPS_IDLE: begin
          end

          // remainder, one bit a cycle
          PPS_DIV: begin
            shift_q <= shift_q << 1;
            part_q  <= div_diff[ELAP_W-1] ? part_sh[NS_W-1:0] : div_diff[NS_W-1:0];
            bit_q   <= bit_q - 1'b1;
            if (bit_q == '0) begin
              state_q <= PPS_LOAD_LO;
            end
          end

          // sample time base plus the period less the remainder
          PPS_LOAD_LO: begin
            load_low_q <= {1'b0, snap_end_q[LO_W-1:0]} + {1'b0, ~part_q[LO_W-1:0]} + 1'b1;
            state_q    <= PPS_LOAD_HI;
          end
          PPS_LOAD_HI: begin
            load_val_q <= {
              snap_end_q[ELAP_W-1:LO_W] + ~(ELAP_W - LO_W)'(part_q[NS_W-1:LO_W]) +
                  (ELAP_W - LO_W)'(load_low_q[LO_W]),
              load_low_q[LO_W-1:0]
            };
            state_q <= PPS_LOAD;
          end

          PPS_LOAD: begin
            state_q <= PPS_READY;
          end

          // A step waits for the sequencer, whose apply gives the first
          // sample on the new grid. A period change leaves at once.
          PPS_READY: begin
            if (!for_step_q || step_apply) begin
              state_q <= PPS_IDLE;
            end
          end

          default: state_q <= PPS_IDLE;
        endcase
      end
    end
  end

  // the search always loads the grid that is not in use
  assign load[0]    = (state_q == PPS_LOAD) && cur_q;
  assign load[1]    = (state_q == PPS_LOAD) && !cur_q;
  assign step_ready = (state_q == PPS_READY) && for_step_q;
  assign grid_ready = (state_q == PPS_READY) && !for_step_q;

  // ==========================================================================
  // Tick detection
  // ==========================================================================

  // Sample n fires when its own grid has a tick in (time base at n, time
  // base at n + 1]. Both compares must have seen the same tick.
  logic [       2:0] tag_q;
  logic [DREM_W-1:0] rem_q;
  logic [DREM_W-1:0] rem_prev_q;
  logic [FRAC_W-1:0] cmp_frac_q;
  logic              fire;
  logic              fire_ok;
  logic              high_q;
  logic              fall_det;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_q      <= '0;
      cmp_frac_q <= '0;
      rem_q      <= '0;
      rem_prev_q <= '0;
    end else begin
      tag_q      <= {tag_q[1:0], tag};
      cmp_frac_q <= frac;
      rem_q      <= DREM_W'({gap8[tag_q[0]], 16'h0000} - REM_W'(cmp_frac_q));
      rem_prev_q <= rem_q;
    end
  end

  assign fire_ok = grid_ok_q[tag_q[2]] && (!high_q || fall_det);
  assign fire    = reach[tag_q[2]] && fire_ok;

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
  logic                  step_fits_q;
  logic [      DREM_W:0] code_diff;
  logic                  code_ge;

  // the rest of the interval is under 16 ns, so a wider shifted step never fits
  assign code_diff = {1'b0, div_rem_q} - {1'b0, step_sh_q[DREM_W-1:0]};
  assign code_ge   = !code_diff[DREM_W] && step_fits_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_rem_q   <= '0;
      step_sh_q   <= '0;
      step_fits_q <= 1'b1;
      code_q      <= '0;
      code_bit_q  <= '0;
      code_busy_q <= 1'b0;
    end else if (fire) begin
      div_rem_q   <= rem_prev_q;
      step_sh_q   <= REM_W'(delay_step) << DLY_CODE_W;
      step_fits_q <= (delay_step[15:DREM_W-DLY_CODE_W] == '0);
      code_q      <= '0;
      code_bit_q  <= 4'(DLY_CODE_W);
      code_busy_q <= 1'b1;
    end else if (code_busy_q) begin
      step_sh_q   <= step_sh_q >> 1;
      step_fits_q <= (step_sh_q[REM_W-1:DREM_W+1] == '0);
      code_bit_q  <= code_bit_q - 1'b1;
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

  // The fall target is the fired tick plus the width, on the time base, and
  // is compared like a tick. The width of at least 20 ns keeps the first
  // samples that can reach it behind the target's own latency.
  logic [ELAP_W-1:0] fire_tick_q;
  logic [  NS_W-1:0] width_q;
  logic              fire_q;
  logic              fire_d_q;
  logic [    LO_W:0] tgt_low_q;
  logic [ELAP_W-1:0] tgt_q;
  logic              tgt_ok_q;
  logic [    LO_W:0] el_lo_q;
  logic [    HI_W:0] el_tb_hi_q;
  logic [    HI_W:0] el_tgt_hi_q;
  logic [       1:0] el_ok_q;
  logic              el_ge_q;
  logic              el_ge_prev_q;
  logic              el_ok_prev_q;
  logic [    HI_W:0] el_hi;

  assign el_hi    = el_tb_hi_q - el_tgt_hi_q - (HI_W + 1)'(el_lo_q[LO_W]);
  assign fall_det = high_q && el_ok_q[1] && el_ok_prev_q && el_ge_q && !el_ge_prev_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fire_tick_q  <= '0;
      width_q      <= '0;
      fire_q       <= 1'b0;
      fire_d_q     <= 1'b0;
      tgt_low_q    <= '0;
      tgt_q        <= '0;
      tgt_ok_q     <= 1'b0;
      el_lo_q      <= '0;
      el_tb_hi_q   <= '0;
      el_tgt_hi_q  <= '0;
      el_ok_q      <= '0;
      el_ge_q      <= 1'b0;
      el_ge_prev_q <= 1'b0;
      el_ok_prev_q <= 1'b0;
      high_q       <= 1'b0;
    end else begin
      // target
      fire_q   <= fire;
      fire_d_q <= fire_q;
      // the width is taken once, with the tick
      if (fire) begin
        fire_tick_q <= tick_q[tag_q[2]];
        width_q     <= width;
      end
      if (fire_q) begin
        tgt_low_q <= {1'b0, fire_tick_q[LO_W-1:0]} + {1'b0, width_q[LO_W-1:0]};
      end
      if (fire_d_q) begin
        tgt_q <= {
          fire_tick_q[ELAP_W-1:LO_W] + (ELAP_W - LO_W)'(width_q[NS_W-1:LO_W]) +
              (ELAP_W - LO_W)'(tgt_low_q[LO_W]),
          tgt_low_q[LO_W-1:0]
        };
      end
      if (fire) begin
        tgt_ok_q <= 1'b0;
      end else if (fire_d_q) begin
        tgt_ok_q <= 1'b1;
      end

      // time base against the target
      el_lo_q      <= {1'b0, elap[LO_W-1:0]} - {1'b0, tgt_q[LO_W-1:0]};
      el_tb_hi_q   <= elap[ELAP_W-1:LO_W];
      el_tgt_hi_q  <= tgt_q[ELAP_W-1:LO_W];
      el_ok_q      <= {el_ok_q[0], tgt_ok_q && !fire_q};
      el_ge_q      <= !el_hi[HI_W];
      el_ge_prev_q <= el_ge_q;
      el_ok_prev_q <= el_ok_q[1];

      if (fire) begin
        high_q <= 1'b1;
      end else if (fall_det) begin
        high_q <= 1'b0;
      end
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
      fall_sr_q <= {fall_sr_q[RISE_AT-1:0], fall_det};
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

  // time-base bits outside the compared window, and the carry of the gap
  logic unused_bits;
  assign unused_bits = ^{
    tb[TB_W-1:TB_FRAC_W+ELAP_W], tb[TB_FRAC_W-1:0], moved[ELAP_W-1:MOVED_W],
    div_diff[ELAP_W-2:NS_W], ge, ge_prev
  };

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

  a_step_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    step_fits_q == (step_sh_q[REM_W-1:DREM_W] == '0));

  a_period_range :
  assert property (@(posedge clk) disable iff (!rst_n) period >= NS_W'(2));

  // a fire only where the compare put the tick inside the sample's cycle
  a_fire_in_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    fire |-> !ge_prev[tag_q[2]] && ge[tag_q[2]] && rem_prev_q != '0);

  // one rise per tick, because the fired grid moves on at once
  a_fire_advances :
  assert property (@(posedge clk) disable iff (!rst_n) fire |-> adv[tag_q[2]]);

  a_one_rise_per_tick :
  assert property (@(posedge clk) disable iff (!rst_n) fire |=> !fire [* SETTLE]);

  // a step's grid is loaded before its first sample arrives
  a_step_after_load :
  assert property (@(posedge clk) disable iff (!rst_n)
    step_apply |-> state_q == PPS_READY && for_step_q);

  a_new_grid_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
    new_grid |-> state_q != PPS_READY && state_q != PPS_LOAD);

  a_step_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) step_start |-> !step_pend_q && !for_step_q);

  // the moved sample lies below two seconds
  a_moved_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    take |-> moved_ns < MOVED_W'(2 * NS_PER_SEC));

  // the tick after the sample lies within one period of it
  a_load_range :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      state_q == PPS_LOAD_HI
  ) |-> load_val_q - snap_tb_q <= ELAP_W'(per_q) && load_val_q != snap_tb_q);

  // a period search never replaces a step's
  a_step_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    for_step_q && !(new_grid && state_q == PPS_IDLE) |=> for_step_q);

  a_load_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(load));
`endif

endmodule
