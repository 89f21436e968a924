// ============================================================================
// mtsu_tb_tod_mon.sv : time-of-day rate and step monitor
// ============================================================================

`timescale 1ns / 1fs

module mtsu_tb_tod_mon
  import mtsu_pkg::*;
  import mtsu_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input tod_t tod
);

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int GRACE_CYCLES = 64;
  localparam int STEP_CYCLES = 4000;
  localparam int MAX_REPORTS = 10;
  localparam int VAL_W = 128;

  typedef logic signed [VAL_W-1:0] value_t;

  typedef struct {
    value_t          amount;
    longint unsigned cycle;
  } step_cmd_t;

  logic            [ RATE_W-1:0] nominal = TOD_CFG_DEFAULT.nominal;
  logic            [       31:0] rate_limit = TOD_CFG_DEFAULT.rate_limit;
  logic            [ RATE_W-1:0] old_nominal = TOD_CFG_DEFAULT.nominal;
  logic            [       31:0] old_rate_limit = TOD_CFG_DEFAULT.rate_limit;
  longint unsigned               changed_cycle = 0;
  step_cmd_t                     commands                                    [$];

  longint unsigned               cycle = 0;
  longint unsigned               cycles_checked = 0;
  int                            steps_seen = 0;
  int                            zero_steps = 0;
  int                            reports = 0;
  bit                            have_prev = 1'b0;
  value_t                        prev_value;
  logic            [   TB_W-1:0] prev_tb;
  logic            [EPOCH_W-1:0] prev_epoch;

  // ==========================================================================
  // Testbench side
  // ==========================================================================

  // NOMINAL and RATE_LIMIT as programmed, both ranges allowed for a while
  function automatic void set_limits(input logic [RATE_W-1:0] new_nominal,
                                     input logic [31:0] new_rate_limit);
    old_nominal = nominal;
    old_rate_limit = rate_limit;
    nominal = new_nominal;
    rate_limit = new_rate_limit;
    changed_cycle = cycle;
  endfunction

  // a step commanded by software or the servo, applied in order
  function automatic void expect_step(input bit neg, input longint sec, input longint ns);
    step_cmd_t cmd;
    value_t    amount = (value_t'(sec) * 1_000_000_000 + value_t'(ns)) * 65536;

    cmd.amount = neg ? -amount : amount;
    cmd.cycle  = cycle;
    commands.push_back(cmd);
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================

  function automatic void report(string msg);
    reports++;
    if (reports <= MAX_REPORTS) begin
      tb_error({"time-of-day monitor: ", msg});
    end else begin
      error_count++;
    end
  endfunction

  function automatic value_t tod_value(input tod_t t);
    return ((value_t'(t.sec) * 1_000_000_000) + value_t'(t.ns)) * 65536 + value_t'(t.frac);
  endfunction

  // visible advance of one cycle at a rate word, in 2^-16 ns
  function automatic value_t floor_step(input logic [RATE_W-1:0] rate);
    return value_t'(rate >> 24);
  endfunction

  function automatic value_t ceil_step(input logic [RATE_W-1:0] rate);
    return value_t'((rate + 44'hFF_FFFF) >> 24);
  endfunction

  function automatic void check_advance(input string what, input value_t delta);
    value_t lo = floor_step(nominal - RATE_W'(rate_limit));
    value_t hi = ceil_step(nominal + RATE_W'(rate_limit));

    if (cycle < changed_cycle + GRACE_CYCLES) begin
      value_t old_lo = floor_step(old_nominal - RATE_W'(old_rate_limit));
      value_t old_hi = ceil_step(old_nominal + RATE_W'(old_rate_limit));
      lo = (old_lo < lo) ? old_lo : lo;
      hi = (old_hi > hi) ? old_hi : hi;
    end
    if (delta < lo || delta > hi) begin
      report($sformatf(
             "%s advanced %.6f ns in one cycle, outside %.6f to %.6f ns",
             what,
             real'(delta) / 65536.0,
             real'(lo) / 65536.0,
             real'(hi) / 65536.0
             ));
    end
  endfunction

  always @(negedge clk) begin
    cycle++;
    if (rst_n !== 1'b1) begin
      have_prev = 1'b0;
      commands.delete();
      nominal = TOD_CFG_DEFAULT.nominal;
      rate_limit = TOD_CFG_DEFAULT.rate_limit;
      changed_cycle = cycle;
    end else if (tod.tb != '0) begin
      value_t value;
      value_t tb_delta;
      value_t jump;

      value = tod_value(tod);
      if (have_prev) begin
        tb_delta = value_t'(tod.tb - prev_tb);
        jump = (value - value_t'(tod.tb)) - (prev_value - value_t'(prev_tb));
        cycles_checked++;
        check_advance("time base", tb_delta);
        if (tod.epoch == prev_epoch) begin
          check_advance("time of day", value - prev_value);
          if (jump > 1 || jump < -1) begin
            report($sformatf(
                   "time of day moved %.6f ns against the time base within epoch %0d",
                   real'(jump) / 65536.0,
                   tod.epoch
                   ));
          end
        end else begin
          steps_seen++;
          if (tod.epoch != prev_epoch + 1'b1) begin
            report($sformatf("epoch moved from %0d to %0d", prev_epoch, tod.epoch));
          end
          if (jump <= 1 && jump >= -1) begin
            zero_steps++;
            if (commands.size() != 0 && commands[0].amount == 0) begin
              void'(commands.pop_front());
            end
          end else if (commands.size() == 0) begin
            report($sformatf(
                   "step of %.3f ns at epoch %0d with no step commanded",
                   real'(jump) / 65536.0,
                   tod.epoch
                   ));
          end else begin
            step_cmd_t cmd;

            cmd = commands.pop_front();
            if (jump - cmd.amount > 1 || jump - cmd.amount < -1) begin
              report($sformatf(
                     "step of %.3f ns at epoch %0d, %.3f ns commanded",
                     real'(jump) / 65536.0,
                     tod.epoch,
                     real'(cmd.amount) / 65536.0
                     ));
            end
          end
        end
      end
      if (commands.size() != 0 && cycle > commands[0].cycle + STEP_CYCLES) begin
        report($sformatf(
               "step of %.3f ns commanded %0d cycles ago never applied",
               real'(commands[0].amount) / 65536.0,
               STEP_CYCLES
               ));
        void'(commands.pop_front());
      end
      prev_value = value;
      prev_tb = tod.tb;
      prev_epoch = tod.epoch;
      have_prev = 1'b1;
    end
  end

  final begin
    $display("time-of-day monitor: %0d cycles checked, %0d steps (%0d of size zero)",
             cycles_checked, steps_seen, zero_steps);
  end

endmodule
