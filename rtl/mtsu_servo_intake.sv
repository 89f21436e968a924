// ============================================================================
// mtsu_servo_intake.sv : servo sample handshake and working settings
// ============================================================================

module mtsu_servo_intake
  import mtsu_pkg::*;
#(
    localparam int SPAN_W = 49
) (
    input logic clk,
    input logic rst_n,

    input servo_cfg_t            cfg,
    input logic       [    31:0] rate_limit,
    input logic       [NS_W-1:0] period,

    input  logic        pps_smp_valid,
    input  ref_sample_t pps_smp,
    output logic        pps_smp_ready,

    input  logic        mbx_smp_valid,
    input  ref_sample_t mbx_smp,
    output logic        mbx_smp_ready,

    input logic idle,
    input logic step_wait,
    input logic restart_pending,

    output servo_cfg_t              cfg_q,
    output logic       [      31:0] limit_q,
    output logic       [SPAN_W-1:0] interval_tb_q,
    output logic       [SPAN_W-1:0] tolerance_q,
    output logic       [SPAN_W-1:0] restart_tol_q,
    output logic       [ ADJ_W-1:0] neg_limit_q,
    output logic                    en_in_q,
    output logic                    settle,
    output logic                    take_used,
    output logic                    enable_rise,
    output logic                    enable_fall,
    output logic                    src_change,
    output logic       [SOFS_W-1:0] offset_q,
    output logic       [  TB_W-1:0] tb_q
);

  // ==========================================================================
  // Handshake
  // ==========================================================================

  logic        [1:0] alive_q;
  logic              src_in_q;
  logic              take_q;
  logic              take_src_q;

  logic              take;
  logic              sel_valid;
  ref_sample_t       sel_smp;
  logic              ready;

  assign sel_valid = cfg_q.src ? mbx_smp_valid : pps_smp_valid;
  assign sel_smp = cfg_q.src ? mbx_smp : pps_smp;

  // Ready waits for the second edge after reset, and falls in the cycle
  // after a take while that take is decided.
  assign ready = alive_q[1] && idle && !take_q && !(cfg_q.en && restart_pending);
  assign pps_smp_ready = ready;
  assign mbx_smp_ready = ready;
  assign take = ready && cfg_q.en && sel_valid;

  // A sample taken in the cycle in which its source is deselected or the
  // servo disabled is dropped, as one of a source not selected.
  assign take_used = take_q && cfg_q.en && (take_src_q == cfg_q.src);

  // ==========================================================================
  // Working settings
  // ==========================================================================

  logic [NS_W-1:0] period_q;

  // The step wait counts as idle for settings, so a disable or a new source
  // is not held up by a step that the register block defers.
  assign settle = (idle && !take_q && !(cfg_q.en && restart_pending)) || step_wait;
  assign enable_rise = settle && en_in_q && !cfg_q.en;
  assign enable_fall = settle && !en_in_q && cfg_q.en;
  assign src_change = settle && en_in_q && cfg_q.en && (src_in_q != cfg_q.src);

  // EN, SRC and the handshake are registered on entry, so that no port
  // drives the wide enables of the loop registers.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q    <= '0;
      en_in_q    <= 1'b0;
      src_in_q   <= 1'b0;
      take_q     <= 1'b0;
      take_src_q <= 1'b0;
      cfg_q      <= SERVO_CFG_DEFAULT;
      limit_q    <= TOD_CFG_DEFAULT.rate_limit;
      period_q   <= TOD_CFG_DEFAULT.period;
    end else begin
      alive_q    <= {alive_q[0], 1'b1};
      en_in_q    <= cfg.en;
      src_in_q   <= cfg.src;
      take_q     <= take;
      take_src_q <= cfg_q.src;
      if (settle) begin
        cfg_q     <= cfg;
        cfg_q.en  <= en_in_q;
        cfg_q.src <= src_in_q;
        limit_q   <= rate_limit;
        period_q  <= period;
      end
    end
  end

  // sample capture, enabled by ready alone
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_q <= '0;
      tb_q     <= '0;
    end else if (ready) begin
      offset_q <= sel_smp.offset;
      tb_q     <= sel_smp.tb;
    end
  end

  // ==========================================================================
  // Derived settings
  // ==========================================================================

  // Ready two cycles after the latch, which the servo never reads earlier.
  // The interval and the tolerance are exact shifts in time-base units, and
  // the tolerance less the interval is subtracted in two halves.
  localparam int SPAN_LOW_W = 25;
  localparam int SPAN_HIGH_W = SPAN_W - SPAN_LOW_W;
  localparam int PPS_TOL_SHIFT = TB_FRAC_W - 1;
  localparam int MBX_TOL_SHIFT = TB_FRAC_W - 3;

  logic [     SPAN_W-1:0] interval_span;
  logic [     SPAN_W-1:0] tolerance_span;
  logic [ SPAN_LOW_W-1:0] next_low_q;
  logic                   next_carry_q;
  logic [SPAN_HIGH_W-1:0] tolerance_high_q;
  logic [SPAN_HIGH_W-1:0] interval_high_q;

  assign interval_span = SPAN_W'(cfg_q.interval) << TB_FRAC_W;
  assign tolerance_span = cfg_q.src ? SPAN_W'(cfg_q.interval) << MBX_TOL_SHIFT :
      SPAN_W'(period_q) << PPS_TOL_SHIFT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interval_tb_q    <= '0;
      tolerance_q      <= '0;
      next_low_q       <= '0;
      next_carry_q     <= 1'b0;
      tolerance_high_q <= '0;
      interval_high_q  <= '0;
      restart_tol_q    <= '0;
      neg_limit_q      <= '0;
    end else begin
      interval_tb_q <= interval_span;
      tolerance_q <= tolerance_span;
      {next_carry_q, next_low_q} <= {1'b0, tolerance_span[SPAN_LOW_W-1:0]} +
          {1'b0, ~interval_span[SPAN_LOW_W-1:0]} + (SPAN_LOW_W + 1)'(1);
      tolerance_high_q <= tolerance_span[SPAN_W-1:SPAN_LOW_W];
      interval_high_q <= interval_span[SPAN_W-1:SPAN_LOW_W];
      restart_tol_q <= {
        tolerance_high_q + ~interval_high_q + SPAN_HIGH_W'(next_carry_q), next_low_q
      };
      neg_limit_q <= ADJ_W'(0) - ADJ_W'(limit_q);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_ready_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !pps_smp_ready && !mbx_smp_ready);

  a_ready_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !idle |-> !pps_smp_ready && !mbx_smp_ready);

  a_one_take :
  assert property (@(posedge clk) disable iff (!rst_n) take_q |-> !ready);

  a_settle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) settle |-> !take_q);

  a_tolerance_next :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $stable(
      {cfg_q, period_q}
  ) |=> restart_tol_q == tolerance_q - interval_tb_q);
`endif

endmodule
