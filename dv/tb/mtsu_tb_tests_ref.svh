// ============================================================================
// mtsu_tb_tests_ref.svh : reference capture tests
// ============================================================================

  // ==========================================================================
  // Model imports
  // ==========================================================================

  import "DPI-C" function void mtsu_model_ref_init(input int seed);
  import "DPI-C" function void mtsu_model_ref_reset();
  import "DPI-C" function real mtsu_model_ref_uniform();
  import "DPI-C" function int mtsu_model_ref_tdc_is_ideal();
  import "DPI-C" function real mtsu_model_ref_tdc_width(input int code);
  import "DPI-C" function int mtsu_model_ref_code_at(input real t_ns);
  import "DPI-C" function void mtsu_model_ref_tb_anchor(input real t_ns, input longint tbase);
  import "DPI-C" function real mtsu_model_ref_tb_at(input real t_ns);
  import "DPI-C" function void mtsu_model_ref_set_epoch(input int epoch);
  import "DPI-C" function real mtsu_model_ref_time_of_tod(input real now_ns, input real tod_ns,
                                                          input int epoch);
  import "DPI-C" function void mtsu_model_ref_config(input int period, input int window,
                                                     input int min_width, input int guard,
                                                     input int reanchor);
  import "DPI-C" function void mtsu_model_ref_enable(input int on);
  import "DPI-C" function void mtsu_model_ref_cal_start(input int log2);
  import "DPI-C" function void mtsu_model_ref_cal_abort();
  import "DPI-C" function void mtsu_model_ref_advance(input real t_ns);
  import "DPI-C" function void mtsu_model_ref_mbx_enable(input int on);
  import "DPI-C" function int mtsu_model_ref_mbx_commit(input int seq);
  import "DPI-C" function int mtsu_model_ref_count(input int which);
  import "DPI-C" function int mtsu_model_ref_events();
  import "DPI-C" function void mtsu_model_ref_clear_events(input int mask);
  import "DPI-C" function int mtsu_model_ref_anchored();
  import "DPI-C" function int mtsu_model_ref_run();
  import "DPI-C" function int mtsu_model_ref_cal_busy();
  import "DPI-C" function int mtsu_model_ref_cal_valid();
  import "DPI-C" function int mtsu_model_ref_cal_edges();
  import "DPI-C" function int mtsu_model_ref_last_code();
  import "DPI-C" function real mtsu_model_ref_capture();
  import "DPI-C" function real mtsu_model_ref_true_tb();
  import "DPI-C" function real mtsu_model_ref_offset();
  import "DPI-C" function real mtsu_model_ref_true_offset();

  // ==========================================================================
  // Registers
  // ==========================================================================

  localparam logic [15:0] REF_IRQ_STATUS     = 16'h018;
  localparam logic [15:0] REF_IRQ_MASK       = 16'h01C;
  localparam logic [15:0] REF_SERVO_CTRL     = 16'h200;
  localparam logic [15:0] REF_SERVO_KP       = 16'h204;
  localparam logic [15:0] REF_SERVO_KI       = 16'h208;
  localparam logic [15:0] REF_SERVO_THRESH   = 16'h210;
  localparam logic [15:0] REF_SERVO_OUTLIER  = 16'h218;
  localparam logic [15:0] REF_SERVO_INTERVAL = 16'h220;
  localparam logic [15:0] REF_SERVO_OFS_LO   = 16'h234;
  localparam logic [15:0] REF_SERVO_OFS_HI   = 16'h238;
  localparam logic [15:0] REF_SERVO_UPDATES  = 16'h250;
  localparam logic [15:0] REF_CTRL           = 16'h300;
  localparam logic [15:0] REF_PPS_WINDOW     = 16'h304;
  localparam logic [15:0] REF_PPS_MIN_WIDTH  = 16'h308;
  localparam logic [15:0] REF_PPS_GUARD      = 16'h30C;
  localparam logic [15:0] REF_PPS_REANCHOR   = 16'h310;
  localparam logic [15:0] REF_STATUS         = 16'h314;
  localparam logic [15:0] REF_PPS_OFS_LO     = 16'h318;
  localparam logic [15:0] REF_PPS_OFS_HI     = 16'h31C;
  localparam logic [15:0] REF_PPS_TB_LO      = 16'h320;
  localparam logic [15:0] REF_PPS_TB_HI      = 16'h324;
  localparam logic [15:0] REF_MBX_CTRL       = 16'h330;
  localparam logic [15:0] REF_MBX_OFS_LO     = 16'h334;
  localparam logic [15:0] REF_MBX_OFS_HI     = 16'h338;
  localparam logic [15:0] REF_MBX_SEQ        = 16'h33C;
  localparam logic [15:0] REF_ACCEPT_CNT     = 16'h340;

  localparam int REF_EVENTS   = 32'h0FF;
  localparam int REF_COUNTERS = 9;


  function automatic string ref_counter_name(input int index);
    case (index)
      0:       return "ACCEPT_CNT";
      1:       return "MISSING_CNT";
      2:       return "EARLY_CNT";
      3:       return "GLITCH_CNT";
      4:       return "REANCHOR_CNT";
      5:       return "MBX_ACCEPT_CNT";
      6:       return "MBX_REJECT_CNT";
      7:       return "MBX_OVERWRITE_CNT";
      default: return "CAL_DONE_CNT";
    endcase
  endfunction

  // ==========================================================================
  // Settings and results
  // ==========================================================================

  // Capture bounds: 1 ps against the model's capture with the same table,
  // 50 ps against the true instant once the table fits the converter.
  localparam real REF_TABLE_TOL_NS = 0.001;
  localparam real REF_BOUND_NS     = 0.050;

  int  ref_period;
  int  ref_window;
  int  ref_min_width;
  int  ref_guard;
  int  ref_reanchor;
  int  ref_log2;
  bit  ref_pps_en;
  bit  ref_table_fits;
  int  ref_epoch;
  int  ref_checks;
  int  ref_accepts_checked;
  real ref_worst_table_ns;
  real ref_worst_true_ns;
  real ref_mbx_last;
  int  ref_mbx_updates;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // The lanes run and the ports stay disabled.
  task automatic ref_bring_up();
    mtsu_model_init(NPORTS, seed);
    mtsu_model_set_interval(interval);
    mtsu_model_ref_init(seed);
    ref_period = 1_000_000_000;
    ref_window = 200_000;
    ref_min_width = 100;
    ref_guard = 1000;
    ref_reanchor = 3;
    ref_log2 = 12;
    ref_pps_en = 1'b0;
    ref_table_fits = 1'b1;
    ref_checks = 0;
    ref_accepts_checked = 0;
    ref_worst_table_ns = 0.0;
    ref_worst_true_ns = 0.0;
    pma_go = 1'b1;
    #50.0;
    lane_rst_n = '1;
    reset_core(20.0);
    repeat (200) @(posedge clk);
    ref_anchor();
    reg_write(REF_IRQ_MASK, REF_EVENTS);
  endtask

  task automatic ref_anchor();
    anchor_tod();
    mtsu_model_ref_tb_anchor(last_snap.t_ns, last_snap.tbase);
    ref_epoch = last_snap.epoch;
    mtsu_model_ref_set_epoch(ref_epoch);
  endtask

  task automatic ref_setup(input int period, input int window, input int min_width,
                           input int guard, input int reanchor);
    ref_period = period;
    ref_window = window;
    ref_min_width = min_width;
    ref_guard = guard;
    ref_reanchor = reanchor;
    reg_write(R_REF_PERIOD, 32'(period));
    reg_write(REF_PPS_WINDOW, 32'(window));
    reg_write(REF_PPS_MIN_WIDTH, 32'(min_width));
    reg_write(REF_PPS_GUARD, 32'(guard));
    reg_write(REF_PPS_REANCHOR, 32'(reanchor));
    mtsu_model_ref_config(period, window, min_width, guard, reanchor);
  endtask

  // REF_CTRL write, told to the model once the write has taken effect
  task automatic ref_ctrl(input bit pps_en, input int log2, input bit cal_start,
                          input bit cal_abort);
    logic [31:0] value;

    value = '0;
    value[0] = pps_en;
    value[8] = cal_start;
    value[9] = cal_abort;
    value[20:16] = 5'(log2);
    reg_write(REF_CTRL, value);
    mtsu_model_ref_advance($realtime);
    ref_pps_en = pps_en;
    mtsu_model_ref_enable(int'(pps_en));
    if (cal_start) begin
      ref_log2 = log2;
      mtsu_model_ref_cal_start(log2);
    end else if (cal_abort) begin
      mtsu_model_ref_cal_abort();
    end
  endtask

  task automatic ref_step(input bit neg, input longint sec, input int ns);
    tod_step(neg, sec, ns);
    ref_epoch = last_snap.epoch;
    mtsu_model_ref_set_epoch(ref_epoch);
  endtask

  // simulation time of the reference tick k, seen offset_ns late on the
  // time of day of the given epoch
  function automatic real ref_tick(input longint k, input real offset_ns, input int epoch);
    return mtsu_model_ref_time_of_tod($realtime, real'(k) * real'(ref_period) + offset_ns,
                                      epoch);
  endfunction

  // index of the first tick at least lead_ns ahead
  function automatic longint ref_next_tick(input real lead_ns);
    real tod = mtsu_model_tod_at($realtime + lead_ns, ref_epoch);

    return longint'($floor(tod / real'(ref_period))) + 1;
  endfunction

  function automatic real ref_abs(input real value);
    return (value < 0.0) ? -value : value;
  endfunction

  task automatic ref_wait_until(input real t_ns);
    if (t_ns > $realtime) begin
      #(t_ns - $realtime);
    end
  endtask

  task automatic ref_read64(input logic [15:0] lo_addr, output longint value);
    logic [31:0] lo;
    logic [31:0] hi;

    reg_read(lo_addr, lo);
    reg_read(lo_addr + 16'h4, hi);
    value = longint'({hi, lo});
  endtask

  function automatic real ref_signed48(input longint raw);
    longint v = raw & 64'h0000_FFFF_FFFF_FFFF;

    if (v[47]) begin
      v = v - (longint'(1) << 48);
    end
    return real'(v) / 65536.0;
  endfunction

  function automatic string ref_event_names(input int bits);
    string names[8] = '{"ACCEPT", "MISSING", "EARLY", "GLITCH", "REANCHOR", "MBX_ACCEPT",
                        "MBX_REJECT", "CAL_DONE"};
    string text = "";

    for (int i = 0; i < 8; i++) begin
      if (bits[i]) begin
        text = {text, (text == "") ? "" : " ", names[i]};
      end
    end
    return (text == "") ? "none" : text;
  endfunction

  // Events, interrupt, counters, status and the last accepted pulse against
  // the model. Tests call it where no pulse decision is due.
  // The check runs in a process of its own, so a simulator that inlines
  // tasks into their callers expands its body once.
  string ref_check_where;
  int    ref_check_seen;
  bit    ref_check_req = 1'b0;

  initial begin
    forever begin
      wait (ref_check_req);
      ref_check_body(ref_check_where, ref_check_seen);
      ref_check_req = 1'b0;
    end
  end

  task automatic ref_check(input string where, output int seen);
    ref_check_where = where;
    ref_check_req   = 1'b1;
    wait (!ref_check_req);
    seen = ref_check_seen;
  endtask

  task automatic ref_check_body(input string where, output int seen);
    logic [31:0] data;
    int          expected;
    longint      raw;

    mtsu_model_ref_advance($realtime);
    expected = mtsu_model_ref_events() & REF_EVENTS;
    reg_read(REF_IRQ_STATUS, data);
    seen = int'(data) & REF_EVENTS;
    if (seen != expected) begin
      tb_error($sformatf("%s: REF_IRQ_STATUS %s, model %s", where, ref_event_names(seen),
                         ref_event_names(expected)));
    end
    if (irq !== ((data[7:0] != 0) ? 1'b1 : 1'b0)) begin
      tb_error($sformatf("%s: irq %b with REF_IRQ_STATUS %h enabled", where, irq, data));
    end
    if (data != 0) begin
      reg_write(REF_IRQ_STATUS, data);
    end
    mtsu_model_ref_clear_events(REF_EVENTS);

    for (int i = 0; i < REF_COUNTERS; i++) begin
      reg_read(REF_ACCEPT_CNT + 16'(4 * i), data);
      if (int'(data) != mtsu_model_ref_count(i)) begin
        tb_error($sformatf("%s: %s %0d, model %0d", where, ref_counter_name(i), data,
                           mtsu_model_ref_count(i)));
      end
    end

    reg_read(REF_STATUS, data);
    if (int'(data[1]) != mtsu_model_ref_cal_busy() ||
        int'(data[2]) != mtsu_model_ref_cal_valid() ||
        (!data[1] && (int'(data[0]) != mtsu_model_ref_anchored() ||
                      int'(data[7:4]) != mtsu_model_ref_run())) ||
        int'(data[15:8]) != mtsu_model_ref_last_code()) begin
      tb_error($sformatf("%s: REF_STATUS %h: anchored %0d cal busy %0d valid %0d run %0d code %0d, model %0d %0d %0d %0d %0d",
                         where, data, data[0], data[1], data[2], data[7:4], data[15:8],
                         mtsu_model_ref_anchored(), mtsu_model_ref_cal_busy(),
                         mtsu_model_ref_cal_valid(), mtsu_model_ref_run(),
                         mtsu_model_ref_last_code()));
    end

    if (mtsu_model_ref_count(0) != 0) begin
      real ofs;
      real capture;
      real err_table;
      real err_true;

      ref_read64(REF_PPS_OFS_LO, raw);
      ofs = ref_signed48(raw);
      ref_read64(REF_PPS_TB_LO, raw);
      capture = real'(raw) / 65536.0;
      err_table = ofs - mtsu_model_ref_offset();
      err_true = ofs - mtsu_model_ref_true_offset();
      if ((seen & 1) != 0) begin
        ref_accepts_checked++;
        $display("%0t %s: offset %.4f ns, model %.4f ns, true %.4f ns (%.1f ps), capture %.4f ns (%.1f ps from the model)",
                 $realtime, where, ofs, mtsu_model_ref_offset(), mtsu_model_ref_true_offset(),
                 err_true * 1000.0, capture, (capture - mtsu_model_ref_capture()) * 1000.0);
      end
      if (ref_abs(err_table) > ref_worst_table_ns) ref_worst_table_ns = ref_abs(err_table);
      if (ref_abs(capture - mtsu_model_ref_capture()) > ref_worst_table_ns) begin
        ref_worst_table_ns = ref_abs(capture - mtsu_model_ref_capture());
      end
      if (ref_table_fits && ref_abs(err_true) > ref_worst_true_ns) ref_worst_true_ns = ref_abs(err_true);
      if (ref_abs(err_table) > REF_TABLE_TOL_NS ||
          ref_abs(capture - mtsu_model_ref_capture()) > REF_TABLE_TOL_NS) begin
        tb_error($sformatf("%s: PPS_OFS %.4f ns PPS_TB %.4f ns, model %.4f ns and %.4f ns",
                           where, ofs, capture, mtsu_model_ref_offset(),
                           mtsu_model_ref_capture()));
      end
      if (ref_table_fits && (ref_abs(err_true) > REF_BOUND_NS ||
                             ref_abs(capture - mtsu_model_ref_true_tb()) > REF_BOUND_NS)) begin
        tb_error($sformatf("%s: PPS_OFS %.4f ns is %.1f ps from the offset of the true instant",
                           where, ofs, err_true * 1000.0));
      end
    end
    ref_checks++;
  endtask

  // The checks that most tests repeat are class methods, so that Verilator
  // compiles them once instead of copying them into every caller.
  class ref_expectations;
    static task ref_check_expect(input string where, input int expected);
      int seen;

      ref_check(where, seen);
      if (seen != expected) begin
        tb_error($sformatf("%s: %s raised, the test expects %s", where, ref_event_names(seen),
                           ref_event_names(expected)));
      end
    endtask

    // one pulse at tick k with an offset, checked half a period later
    static task ref_tick_pulse(input string where, input longint k, input real offset_ns,
                               input real width_ns, input int expected);
      real t = ref_tick(k, offset_ns, ref_epoch);

      u_pps.pulse(t, width_ns);
      ref_wait_until(t + real'(ref_period) / 2.0);
      ref_check_expect(where, expected);
    endtask
  endclass

  task automatic ref_check_expect(input string where, input int expected);
    ref_expectations::ref_check_expect(where, expected);
  endtask

  task automatic ref_tick_pulse(input string where, input longint k, input real offset_ns,
                                input real width_ns, input int expected);
    ref_expectations::ref_tick_pulse(where, k, offset_ns, width_ns, expected);
  endtask

  // Rising edges from a free-running source. The period is a fraction of a
  // core cycle off a whole number, so the phases cover the cycle evenly.
  task automatic ref_fast_edges(input int count, input real period_ns, input real jitter_ns);
    real t = $realtime + 20.0;

    for (int i = 0; i < count; i++) begin
      u_pps.pulse(t, 8.0);
      ref_wait_until(t);
      t = t + period_ns + jitter_ns * (mtsu_model_ref_uniform() - 0.5);
    end
    #40.0;
  endtask

  task automatic ref_report();
    $display("reference checks: %0d, accepted pulses checked %0d, worst %.2f ps from the model capture, worst %.2f ps from the true instant",
             ref_checks, ref_accepts_checked, ref_worst_table_ns * 1000.0,
             ref_worst_true_ns * 1000.0);
    $display("cover PPS edge moved before a clock edge: %0d", u_pps.moved_early);
    $display("cover PPS edge moved after a clock edge: %0d", u_pps.moved_late);
  endtask

  // ==========================================================================
  // Pulse trains
  // ==========================================================================

  task automatic test_pps_train();
    longint k;
    real    offset = 10000.0 * (mtsu_model_ref_uniform() - 0.5);

    ref_bring_up();
    ref_setup(20_000, 2_000, 200, 1_000, 3);
    ref_ctrl(1'b1, 12, 1'b0, 1'b0);
    k = ref_next_tick(2000.0);
    $display("pps_train: offset %.3f ns, drift 0.37 ns per pulse, jitter 3 ns", offset);
    for (int i = 0; i < 16; i++) begin
      real jitter = 6.0 * (mtsu_model_ref_uniform() - 0.5);
      ref_tick_pulse($sformatf("pulse %0d", i), k + i, offset + 0.37 * i + jitter, 500.0, 1);
    end
    ref_report();
  endtask

  task automatic test_pps_missing_then_early();
    longint k;
    real    offset = 2345.678;
    real    t;

    ref_bring_up();
    ref_setup(20_000, 2_000, 200, 1_000, 3);
    ref_ctrl(1'b1, 12, 1'b0, 1'b0);
    k = ref_next_tick(2000.0);
    for (int i = 0; i < 3; i++) begin
      ref_tick_pulse($sformatf("pulse %0d", i), k + i, offset, 500.0, 1);
    end

    // tick k + 3 missing
    ref_wait_until(ref_tick(k + 3, offset, ref_epoch) + 10_000.0);
    ref_check_expect("missing pulse", 2);

    // early by 6 us, then on time
    t = ref_tick(k + 4, offset - 6000.0, ref_epoch);
    u_pps.pulse(t, 500.0);
    ref_wait_until(t + 3000.0);
    ref_check_expect("early pulse", 4);
    t = ref_tick(k + 4, offset, ref_epoch);
    u_pps.pulse(t, 500.0);
    ref_wait_until(t + 10_000.0);
    ref_check_expect("on-time pulse after the early one", 1);
    ref_tick_pulse("next pulse", k + 5, offset + 1.5, 500.0, 1);

    // three missing in a row, then on time again
    ref_wait_until(ref_tick(k + 8, offset, ref_epoch) + 10_000.0);
    ref_check_expect("three missing", 2);
    ref_tick_pulse("on time after three missing", k + 9, offset, 500.0, 1);
    ref_report();
  endtask

  // Pulses 100 ns inside and outside the window on either side. The guard
  // of a pulse late in the window ends after X + PPS_WINDOW.
  task automatic test_pps_window_edges();
    longint k;
    real    offset = -777.0;

    ref_bring_up();
    ref_setup(20_000, 2_000, 200, 1_000, 3);
    ref_ctrl(1'b1, 12, 1'b0, 1'b0);
    k = ref_next_tick(2000.0);
    ref_tick_pulse("anchor", k, offset, 500.0, 1);
    ref_tick_pulse("late within the window", k + 1, offset + 1900.0, 500.0, 1);
    ref_tick_pulse("early within the window", k + 2, offset, 500.0, 1);
    ref_tick_pulse("late past the window", k + 3, offset + 2100.0, 500.0, 2 | 4);
    ref_tick_pulse("early past the window", k + 4, offset - 2100.0, 500.0, 4 | 2);
    ref_tick_pulse("on time", k + 5, offset, 500.0, 1);
    ref_tick_pulse("narrow and late within the window", k + 6, offset + 1500.0, 50.0, 8 | 2);
    ref_tick_pulse("on time again", k + 7, offset, 500.0, 1);
    ref_report();
  endtask

  task automatic test_pps_glitch();
    longint k;
    real    offset = -1234.5;
    real    t;

    ref_bring_up();
    ref_setup(20_000, 2_000, 200, 1_000, 3);
    ref_ctrl(1'b1, 12, 1'b0, 1'b0);
    k = ref_next_tick(2000.0);
    ref_tick_pulse("pulse 0", k, offset, 500.0, 1);
    ref_tick_pulse("pulse 1", k + 1, offset, 500.0, 1);

    // narrow pulse on time, so also missing
    ref_tick_pulse("narrow pulse", k + 2, offset, 50.0, 8 | 2);

    // second rising edge within the guard
    t = ref_tick(k + 3, offset, ref_epoch);
    u_pps.pulse(t, 300.0);
    u_pps.pulse(t + 600.0, 300.0);
    ref_wait_until(t + 10_000.0);
    ref_check_expect("second edge within the guard", 8 | 2);

    // narrow pulse between ticks
    u_pps.pulse(t + 12_000.0, 30.0);
    ref_wait_until(t + 15_000.0);
    ref_check_expect("narrow pulse between ticks", 8);

    // overlapping pulses merge into one wide pulse
    t = ref_tick(k + 4, offset, ref_epoch);
    u_pps.pulse(t, 300.0);
    u_pps.pulse(t + 200.0, 400.0);
    ref_wait_until(t + 10_000.0);
    ref_check_expect("merged pulse", 1);

    // a second edge just past the guard opens a new candidate
    t = ref_tick(k + 5, offset, ref_epoch);
    u_pps.pulse(t, 300.0);
    u_pps.pulse(t + 1500.0, 300.0);
    ref_wait_until(t + 10_000.0);
    ref_check_expect("second edge past the guard", 1 | 4);
    ref_tick_pulse("pulse 6", k + 6, offset, 500.0, 1);
    ref_report();
  endtask

  task automatic test_pps_reanchor();
    longint k;
    real    offset_a = 1500.25;
    real    offset_b = offset_a + 7000.0;
    real    offset_c = offset_b - 6000.0;
    real    offset_d = -4321.0;
    logic [31:0] data;

    ref_bring_up();
    ref_setup(20_000, 2_000, 200, 1_000, 3);
    ref_ctrl(1'b1, 12, 1'b0, 1'b0);
    k = ref_next_tick(2000.0);
    for (int i = 0; i < 3; i++) begin
      ref_tick_pulse($sformatf("pulse %0d", i), k + i, offset_a, 500.0, 1);
    end

    // phase moved 7 us late: two early pulses, then the third moves the anchor
    ref_tick_pulse("moved 1", k + 3, offset_b, 500.0, 2 | 4);
    ref_tick_pulse("moved 2", k + 4, offset_b, 500.0, 2 | 4);
    ref_tick_pulse("moved 3", k + 5, offset_b, 500.0, 2 | 1 | 16);
    ref_tick_pulse("after the move", k + 6, offset_b, 500.0, 1);
    ref_tick_pulse("after the move", k + 7, offset_b, 500.0, 1);

    // a run broken by a pulse off the one-period spacing starts again
    ref_tick_pulse("run 1", k + 8, offset_c, 500.0, 4 | 2);
    ref_tick_pulse("run restarted", k + 9, offset_c + 3000.0, 500.0, 4 | 2);
    ref_tick_pulse("run 2", k + 10, offset_c + 3000.0, 500.0, 4 | 2);
    ref_tick_pulse("run 3", k + 11, offset_c + 3000.0, 500.0, 1 | 16);

    // disabling clears the anchor, and the first pulse after enabling anchors
    ref_ctrl(1'b0, 12, 1'b0, 1'b0);
    reg_read(REF_STATUS, data);
    if (data[0] || data[7:4] != 0) begin
      tb_error($sformatf("REF_STATUS %h after PPS_EN cleared", data));
    end
    ref_tick_pulse("while disabled", k + 12, offset_c + 3000.0, 500.0, 0);
    ref_ctrl(1'b1, 12, 1'b0, 1'b0);
    ref_tick_pulse("new anchor", k + 13, offset_d, 500.0, 1);
    ref_tick_pulse("after the new anchor", k + 14, offset_d, 500.0, 1);
    ref_report();
  endtask

  // The reference keeps its own grid, so pulses follow the first epoch.
  task automatic test_pps_step_between_pulses();
    longint k;
    int     grid_epoch;
    real    offset = 6000.0;
    real    t;

    ref_bring_up();
    ref_setup(20_000, 2_000, 200, 2_000, 3);
    ref_ctrl(1'b1, 12, 1'b0, 1'b0);
    grid_epoch = ref_epoch;
    k = ref_next_tick(2000.0);
    for (int i = 0; i < 3; i++) begin
      ref_tick_pulse($sformatf("pulse %0d", i), k + i, offset, 500.0, 1);
    end
    ref_step(1'b0, 0, 3250);
    t = ref_tick(k + 3, offset, grid_epoch);
    u_pps.pulse(t, 500.0);
    ref_wait_until(t + 10_000.0);
    ref_check_expect("pulse after a 3250 ns step", 1);
    ref_step(1'b0, 1, 777);
    t = ref_tick(k + 4, offset, grid_epoch);
    u_pps.pulse(t, 500.0);
    ref_wait_until(t + 10_000.0);
    ref_check_expect("pulse after a 1 s 777 ns step", 1);
    ref_step(1'b1, 0, 5000);
    t = ref_tick(k + 5, offset, grid_epoch);
    u_pps.pulse(t, 500.0);
    ref_wait_until(t + 10_000.0);
    ref_check_expect("pulse after a -5000 ns step", 1);

    // step between the edge and the end of the guard
    t = ref_tick(k + 6, offset, grid_epoch);
    u_pps.pulse(t, 500.0);
    ref_wait_until(t + 100.0);
    ref_step(1'b0, 0, 1111);
    $display("step issued %.1f ns after the pulse edge", u_axil.last_aw_ns - t);
    if (u_axil.last_aw_ns - t > real'(ref_guard) - 300.0) begin
      tb_error("the step was not issued within the guard time of the pulse");
    end
    ref_wait_until(t + 10_000.0);
    ref_check_expect("step within the guard", 1);
    t = ref_tick(k + 7, offset, grid_epoch);
    u_pps.pulse(t, 500.0);
    ref_wait_until(t + 10_000.0);
    ref_check_expect("pulse after the step within the guard", 1);
    ref_report();
  endtask

  // ==========================================================================
  // Pulse phase against the core clock
  // ==========================================================================

  task automatic test_pps_near_edge();
    longint k;
    real    phases[$];
    real    offset = 432.1;
    real    near[8] = '{-0.019, -0.012, -0.005, -0.001, 0.001, 0.005, 0.012, 0.019};

    for (int i = 0; i < 32; i++) begin
      phases.push_back((real'(i) + 0.5) / 32.0 * CORE_PERIOD_NS);
    end
    foreach (near[i]) begin
      phases.push_back(CORE_PERIOD_NS + near[i]);
      phases.push_back(CORE_PERIOD_NS / 2.0 + near[i]);
    end
    ref_bring_up();
    ref_setup(10_000, 1_000, 100, 500, 3);
    ref_ctrl(1'b1, 12, 1'b0, 1'b0);
    k = ref_next_tick(2000.0);
    foreach (phases[i]) begin
      real    base = ref_tick(k + i, offset, ref_epoch);
      longint n = longint'($floor(base / CORE_PERIOD_NS));
      real    t = real'(n) * CORE_PERIOD_NS + phases[i];

      u_pps.pulse(t, 250.0);
      ref_wait_until(t + 5000.0);
      ref_check_expect($sformatf("phase %.3f ns", phases[i]), 1);
    end
    if (u_pps.moved_early == 0 || u_pps.moved_late == 0) begin
      tb_error("the synchronizer model did not resolve both ways");
    end
    ref_report();
  endtask

  // ==========================================================================
  // Calibration
  // ==========================================================================

  task automatic ref_random_pulses(input string what, input int count, input longint k,
                                   input real offset_ns, input int first_expected);
    for (int i = 0; i < count; i++) begin
      real jitter = CORE_PERIOD_NS * mtsu_model_ref_uniform();
      ref_tick_pulse($sformatf("%s %0d", what, i), k + i, offset_ns + jitter, 300.0,
                     (i == 0) ? first_expected : 1);
    end
  endtask

  task automatic ref_expect_busy(input string where, input bit busy);
    logic [31:0] data;

    reg_read(REF_STATUS, data);
    if (data[1] != busy) begin
      tb_error($sformatf("%s: CAL_BUSY %b, expected %b after %0d edges", where, data[1], busy,
                         mtsu_model_ref_cal_edges()));
    end
  endtask

  // The specification gives no latency from the last edge to the new
  // table, so the wait is bounded at 2048 core cycles and reported.
  task automatic ref_wait_cal_done(input string where);
    logic [31:0] data;
    real         t_edge = u_pps.last_edge_ns();

    forever begin
      reg_read(REF_STATUS, data);
      if (!data[1] || $realtime - t_edge > 2048.0 * CORE_PERIOD_NS) begin
        break;
      end
    end
    if (data[1]) begin
      tb_error($sformatf("%s: CAL_BUSY still set 2048 cycles after the last edge", where));
    end else begin
      $display("%s: calibration done within %.0f core cycles of the last edge", where,
               ($realtime - t_edge) / CORE_PERIOD_NS);
    end
  endtask

  task automatic test_tdc_calibration();
    longint k;
    real    offset = 777.75;
    real    weyl = (16.0 + 0.6180339887) * CORE_PERIOD_NS;
    real    largest = 0.0;
    real    wide = 0.0;
    real    narrow = 2.0;
    int     missing = 0;

    ref_bring_up();
    u_pps.set_tdc_dnl(seed, 0.5, 4);
    for (int c = 0; c < 256; c++) begin
      real w = mtsu_model_ref_tdc_width(c);
      if (w == 0.0) missing++;
      else if (w < narrow) narrow = w;
      if (w > wide) wide = w;
    end
    $display("converter: widest bin %.3f, narrowest %.3f, %0d missing codes", wide, narrow,
             missing);
    ref_table_fits = 1'b0;
    ref_setup(10_000, 1_000, 100, 500, 3);
    ref_ctrl(1'b1, 12, 1'b0, 1'b0);

    // ideal table on an uneven converter, pulses mid-range where it is worst
    k = ref_next_tick(2000.0);
    for (int i = 0; i < 6; i++) begin
      real    base = ref_tick(k + i, offset, ref_epoch);
      longint n = longint'($floor(base / CORE_PERIOD_NS));
      real    t = real'(n + 1) * CORE_PERIOD_NS - CORE_PERIOD_NS * (0.35 + 0.06 * i);

      u_pps.pulse(t, 300.0);
      ref_wait_until(t + 5000.0);
      ref_check_expect($sformatf("ideal table %0d", i), 1);
      if (ref_abs(mtsu_model_ref_offset() - mtsu_model_ref_true_offset()) > largest) begin
        largest = ref_abs(mtsu_model_ref_offset() - mtsu_model_ref_true_offset());
      end
    end
    $display("ideal table on this converter: up to %.1f ps off", largest * 1000.0);
    if (largest < 2.0 * REF_BOUND_NS) begin
      tb_error("the converter is too close to ideal for the calibration to show");
    end

    // a biased partial histogram, discarded by the restart
    ref_ctrl(1'b1, 12, 1'b1, 1'b0);
    ref_fast_edges(1000, 17.0 * CORE_PERIOD_NS + 0.0001, 0.0);
    ref_check_expect("calibration part way", 0);
    ref_expect_busy("calibration part way", 1'b1);
    ref_ctrl(1'b1, 12, 1'b1, 1'b0);
    ref_fast_edges(4095, weyl, 0.002);
    ref_check_expect("one edge short", 0);
    ref_expect_busy("one edge short", 1'b1);
    ref_fast_edges(1, weyl, 0.0);
    ref_wait_cal_done("calibration complete");
    ref_check_expect("calibration complete", 128);
    ref_table_fits = 1'b1;

    // captures with the new table, first pulse anchors afresh
    k = ref_next_tick(2000.0);
    ref_random_pulses("calibrated", 24, k, offset, 1);

    // start and abort in one write start, and an abort keeps the table
    ref_ctrl(1'b1, 12, 1'b1, 1'b1);
    ref_expect_busy("CAL_START with CAL_ABORT", 1'b1);
    ref_fast_edges(500, 17.0 * CORE_PERIOD_NS + 0.0001, 0.0);
    ref_ctrl(1'b1, 12, 1'b0, 1'b1);
    ref_check_expect("calibration aborted", 0);
    k = ref_next_tick(2000.0);
    ref_random_pulses("after the abort", 6, k, offset, 1);

    // CAL_LOG2 below the range counts 2^8 edges
    ref_ctrl(1'b1, 3, 1'b1, 1'b0);
    ref_fast_edges(255, weyl, 0.002);
    ref_expect_busy("255 edges at CAL_LOG2 3", 1'b1);
    ref_fast_edges(1, weyl, 0.0);
    ref_wait_cal_done("calibration of 256 edges");
    ref_check_expect("calibration of 256 edges", 128);
    ref_table_fits = 1'b0;
    k = ref_next_tick(2000.0);
    ref_random_pulses("after 256 edges", 3, k, offset, 1);
    ref_report();
  endtask

  // ==========================================================================
  // Host mailbox
  // ==========================================================================

  // The servo, with zero gains and no step threshold, is used only to show
  // the offset that each accepted commit carried.
  task automatic ref_commit(input int seq, input real offset_ns, input int expected);
    longint raw = longint'(offset_ns * 65536.0);
    logic [31:0] data;
    int     accepted;
    int     seen;
    longint servo_ofs;

    reg_write(REF_MBX_OFS_LO, raw[31:0]);
    reg_write(REF_MBX_OFS_HI, {16'h0, raw[47:32]});
    reg_write(REF_MBX_SEQ, 32'(seq));
    accepted = mtsu_model_ref_mbx_commit(seq);
    if (accepted != expected) begin
      tb_error($sformatf("model takes commit %0d as %0d, the test expects %0d", seq, accepted,
                         expected));
    end
    if (accepted == 1) begin
      ref_mbx_last = real'(raw) / 65536.0;
      ref_mbx_updates++;
    end
    #12_000.0;
    ref_check($sformatf("commit %0d", seq), seen);
    reg_read(REF_SERVO_UPDATES, data);
    ref_read64(REF_SERVO_OFS_LO, servo_ofs);
    if (int'(data) != ref_mbx_updates || ref_signed48(servo_ofs) != ref_mbx_last) begin
      tb_error($sformatf("commit %0d: servo used %0d samples, last offset %.5f ns, expected %0d and %.5f ns",
                         seq, data, ref_signed48(servo_ofs), ref_mbx_updates, ref_mbx_last));
    end
  endtask

  task automatic test_mailbox_sequence();
    ref_bring_up();
    ref_mbx_last = 0.0;
    ref_mbx_updates = 0;
    reg_write(REF_SERVO_KP, 0);
    reg_write(REF_SERVO_KI, 0);
    reg_write(REF_SERVO_THRESH, 32'hFFFF_FFFF);
    reg_write(REF_SERVO_OUTLIER, 0);
    reg_write(REF_SERVO_INTERVAL, 10_000);
    reg_write(REF_SERVO_CTRL, 32'h3);
    reg_write(REF_MBX_CTRL, 1);
    mtsu_model_ref_mbx_enable(1);
    ref_commit(5, -123456.789, 1);
    ref_commit(6, 987654.321, 1);
    ref_commit(8, 55.5, 0);
    ref_commit(9, -2147483000.25, 1);
    ref_commit(9, 42.0, 0);
    ref_commit(10, 2147483000.75, 1);

    // wrap of the number, and a new first commit after enabling again
    ref_commit(16'hFFFF, 1.0, 0);
    ref_commit(0, -1.0, 1);
    reg_write(REF_MBX_CTRL, 0);
    mtsu_model_ref_mbx_enable(0);
    reg_write(REF_MBX_CTRL, 1);
    mtsu_model_ref_mbx_enable(1);
    ref_commit(3, 333.333, 1);
    ref_commit(4, -444.444, 1);
    ref_commit(4, 0.5, 0);
    ref_report();
  endtask

  localparam logic [15:0] REF_SERVO_STATUS   = 16'h230;
  localparam logic [15:0] REF_SERVO_STEPS    = 16'h254;
  localparam logic [15:0] REF_MBX_ACCEPT_CNT = 16'h354;
  localparam logic [15:0] REF_MBX_REJECT_CNT = 16'h358;
  localparam logic [15:0] REF_MBX_OVERWRITES = 16'h35C;

  // Three commits back to back against a servo busy with the first one's PI
  // update. The specification gives no update latency, so the exact count of
  // overwrites is open and the test holds the counts to the sum rule.
  task automatic test_mailbox_overwrite();
    real         offsets[3] = '{-250.5, 125.25, 62.125};
    int          accepted = 0;
    logic [31:0] data;
    logic [31:0] accepts;
    logic [31:0] rejects;
    logic [31:0] overwrites;
    logic [31:0] updates;
    longint      servo_ofs;

    ref_bring_up();
    reg_write(REF_SERVO_KP, 32'd16);
    reg_write(REF_SERVO_KI, 32'd4);
    reg_write(REF_SERVO_THRESH, 32'hFFFF_FFFF);
    reg_write(REF_SERVO_OUTLIER, 0);
    reg_write(REF_SERVO_INTERVAL, 100_000);
    reg_write(REF_SERVO_CTRL, 32'h3);
    reg_write(REF_MBX_CTRL, 1);
    mtsu_model_ref_mbx_enable(1);
    repeat (50) @(posedge clk);
    reg_write(REF_IRQ_STATUS, 32'h7FF);

    // commits back to back
    foreach (offsets[i]) begin
      longint raw = longint'(offsets[i] * 65536.0);

      reg_write(REF_MBX_OFS_LO, raw[31:0]);
      reg_write(REF_MBX_OFS_HI, {16'h0, raw[47:32]});
      reg_write(REF_MBX_SEQ, 32'(100 + i));
      accepted += mtsu_model_ref_mbx_commit(100 + i);
    end
    if (accepted != 3) begin
      tb_error($sformatf("model accepts %0d of the 3 commits", accepted));
    end
    #2000.0;

    // counts
    reg_read(REF_MBX_ACCEPT_CNT, accepts);
    reg_read(REF_MBX_REJECT_CNT, rejects);
    reg_read(REF_MBX_OVERWRITES, overwrites);
    reg_read(REF_SERVO_UPDATES, updates);
    ref_read64(REF_SERVO_OFS_LO, servo_ofs);
    $display("mailbox overwrite: %0d accepted, %0d rejected, %0d overwritten, %0d used by the servo, last used offset %.5f ns",
             accepts, rejects, overwrites, updates, ref_signed48(servo_ofs));
    if (int'(accepts) != accepted || rejects != 0) begin
      tb_error($sformatf("MBX_ACCEPT_CNT %0d MBX_REJECT_CNT %0d, expected %0d and 0", accepts,
                         rejects, accepted));
    end

    // The first commit meets an idle servo and is used. The last is never
    // replaced and is taken once the update ends, then discarded because it
    // comes before the next grid boundary less G. Only the middle one can be
    // overwritten, so by accepted = used + discarded + overwritten the count
    // is at most one, and the test requires the overwrite.
    if (updates != 1 || ref_signed48(servo_ofs) != offsets[0]) begin
      tb_error($sformatf("servo used %0d samples, last offset %.5f ns, expected 1 and %.5f ns",
                         updates, ref_signed48(servo_ofs), offsets[0]));
    end
    if (overwrites != 1) begin
      tb_error($sformatf("MBX_OVERWRITE_CNT %0d, expected 1 (commits %0d, servo updates %0d)",
                         overwrites, accepts, updates));
    end

    // no step, outlier or holdover
    for (int i = 0; i < 3; i++) begin
      reg_read(REF_SERVO_STEPS + 16'(4 * i), data);
      if (data != 0) begin
        tb_error($sformatf("servo counter at %h reads %0d, expected 0", REF_SERVO_STEPS + 16'(4 * i),
                           data));
      end
    end
    reg_read(REF_SERVO_STATUS, data);
    if (data[1:0] != 2'd1 || data[16]) begin
      tb_error($sformatf("SERVO_STATUS %h, expected tracking with no step waiting", data));
    end

    // interrupts
    reg_read(REF_IRQ_STATUS, data);
    if (data[10:0] != 11'h020) begin
      tb_error($sformatf("REF_IRQ_STATUS %h, expected MBX_ACCEPT alone (020)", data));
    end
    if (irq !== 1'b1) begin
      tb_error("irq low with MBX_ACCEPT set and enabled");
    end
    reg_write(REF_IRQ_STATUS, data);
    reg_read(REF_IRQ_STATUS, data);
    if (data[10:0] != 0) begin
      tb_error($sformatf("REF_IRQ_STATUS %h after clearing", data));
    end
  endtask

  // ==========================================================================
  // Core reset
  // ==========================================================================

  // every register of the unit at its reset value
  task automatic ref_expect_reset_values(input string where);
    logic [31:0] data;
    logic [15:0] addrs[$] = '{REF_CTRL, REF_PPS_WINDOW, REF_PPS_MIN_WIDTH, REF_PPS_GUARD,
                              REF_PPS_REANCHOR, REF_STATUS, REF_PPS_OFS_LO, REF_PPS_OFS_HI,
                              REF_PPS_TB_LO, REF_PPS_TB_HI, REF_MBX_CTRL, REF_MBX_OFS_LO,
                              REF_MBX_OFS_HI, REF_MBX_SEQ, REF_IRQ_STATUS, REF_IRQ_MASK,
                              R_REF_PERIOD};
    logic [31:0] values[$] = '{32'h000C0000, 32'h00030D40, 32'h64, 32'h3E8, 32'h3, 0, 0, 0,
                               0, 0, 0, 0, 0, 0, 0, 0, 32'h3B9ACA00};

    // the code field follows rising edges that arrive after the release
    values[5][15:8] = 8'(mtsu_model_ref_last_code());
    foreach (addrs[i]) begin
      reg_read(addrs[i], data);
      if (data != values[i]) begin
        tb_error($sformatf("%s: register %h reads %h, reset value %h", where, addrs[i], data,
                           values[i]));
      end
    end
    for (int i = 0; i < REF_COUNTERS; i++) begin
      reg_read(REF_ACCEPT_CNT + 16'(4 * i), data);
      if (data != 0) begin
        tb_error($sformatf("%s: %s %0d after reset", where, ref_counter_name(i), data));
      end
    end
  endtask

  // core reset asserted now, with one register access presented during it
  task automatic ref_core_reset(input bit write, output real t_release);
    logic [31:0] data;
    logic [1:0]  resp;
    real         release_ns;

    tod_monitor_on = 1'b0;
    #0.37;
    rst_n = 1'b0;
    mtsu_model_ref_reset();
    fork
      release_core_reset(release_ns);
      if (write) begin
        u_axil.write(REF_PPS_WINDOW, 32'h2710, resp);
      end else begin
        u_axil.read(REF_CTRL, data, resp);
      end
    join
    t_release = release_ns;
    reset_release_ns = release_ns;
    if (write) begin
      check_first_cycle("write", u_axil.last_aw_ns - release_ns);
      reg_read(REF_PPS_WINDOW, data);
      if (resp != 2'b00 || data != 32'h2710) begin
        tb_error($sformatf("PPS_WINDOW write in the first cycle after reset responded %0d, reads %h",
                           resp, data));
      end
      reg_write(REF_PPS_WINDOW, 32'h00030D40);
    end else begin
      check_first_cycle("read", u_axil.last_ar_ns - release_ns);
      if (resp != 2'b00 || data != 32'h000C0000) begin
        tb_error($sformatf("REF_CTRL read in the first cycle after reset returned %h, response %0d",
                           data, resp));
      end
    end
    have_last_snap = 1'b0;
    mtsu_model_ref_reset();
    repeat (200) @(posedge clk);
    ref_anchor();
  endtask

  task automatic test_ref_reset();
    longint k;
    real    offset = 3333.3;
    real    weyl = (16.0 + 0.6180339887) * CORE_PERIOD_NS;
    real    t;
    real    t_release;

    ref_bring_up();
    u_pps.set_tdc_dnl(seed, 0.5, 4);
    ref_setup(10_000, 1_000, 100, 500, 3);
    ref_ctrl(1'b1, 12, 1'b0, 1'b0);
    ref_table_fits = 1'b0;
    k = ref_next_tick(2000.0);
    for (int i = 0; i < 3; i++) begin
      ref_tick_pulse($sformatf("pulse %0d", i), k + i, offset, 300.0, 1);
    end

    // reset while a pulse is high and undecided, another pulse within it
    t = ref_tick(k + 3, offset, ref_epoch);
    u_pps.pulse(t, 300.0);
    u_pps.pulse(t + 230.0 + 20.0 * mtsu_model_ref_uniform(), 20.0);
    ref_wait_until(t + 200.0);
    ref_core_reset(1'b0, t_release);
    ref_expect_reset_values("after a reset in a pulse train");
    reg_write(REF_IRQ_MASK, REF_EVENTS);
    ref_setup(10_000, 1_000, 100, 500, 3);
    ref_ctrl(1'b1, 12, 1'b0, 1'b0);
    k = ref_next_tick(2000.0);
    for (int i = 0; i < 3; i++) begin
      ref_tick_pulse($sformatf("after reset %0d", i), k + i, offset, 300.0, 1);
    end

    // calibrate, then reset in a second calibration with edges running on
    ref_ctrl(1'b1, 8, 1'b1, 1'b0);
    ref_fast_edges(256, weyl, 0.002);
    ref_wait_cal_done("first calibration");
    ref_check_expect("first calibration", 128);
    k = ref_next_tick(2000.0);
    ref_random_pulses("calibrated", 2, k, offset, 1);
    ref_ctrl(1'b1, 10, 1'b1, 1'b0);
    ref_fast_edges(300, weyl, 0.002);
    fork
      ref_fast_edges(100, weyl, 0.002);
      begin
        #(40.0 * weyl);
        ref_core_reset(1'b1, t_release);
      end
    join
    #200.0;
    ref_expect_reset_values("after a reset in a calibration");
    reg_write(REF_IRQ_MASK, REF_EVENTS);
    ref_setup(10_000, 1_000, 100, 500, 3);
    ref_ctrl(1'b1, 12, 1'b0, 1'b0);
    k = ref_next_tick(2000.0);
    ref_random_pulses("ideal table after reset", 2, k, offset, 1);

    // a calibration after the reset counts from zero
    ref_ctrl(1'b1, 8, 1'b1, 1'b0);
    ref_fast_edges(255, weyl, 0.002);
    ref_expect_busy("255 edges after reset", 1'b1);
    ref_fast_edges(1, weyl, 0.0);
    ref_wait_cal_done("calibration after reset");
    ref_check_expect("calibration after reset", 128);
    k = ref_next_tick(2000.0);
    ref_random_pulses("calibrated after reset", 2, k, offset, 1);
    ref_report();
  endtask

  // ==========================================================================
  // Default period
  // ==========================================================================

  task automatic test_pps_default_period_in();
    snap_t s;
    real   t;

    ref_bring_up();
    ref_ctrl(1'b1, 12, 1'b0, 1'b0);
    check_tod(s);
    ref_step(1'b0, 0, 1_000_000_000 - s.ns - 40_000);

    t = mtsu_model_ref_time_of_tod($realtime, 1e9 - 1234.5, ref_epoch);
    u_pps.pulse(t, 2000.0);
    ref_wait_until(t + 10_000.0);
    ref_check_expect("pulse before the second", 1);

    ref_ctrl(1'b0, 12, 1'b0, 1'b0);
    ref_ctrl(1'b1, 12, 1'b0, 1'b0);
    ref_step(1'b1, 0, 20_000);
    t = mtsu_model_ref_time_of_tod($realtime, 1e9 + 777.25, ref_epoch);
    u_pps.pulse(t, 2000.0);
    ref_wait_until(t + 10_000.0);
    ref_check_expect("pulse after the second", 1);

    t = mtsu_model_ref_time_of_tod($realtime, 1e9 + 30_000.0, ref_epoch);
    u_pps.pulse(t, 2000.0);
    ref_wait_until(t + 10_000.0);
    ref_check_expect("pulse 30 us later", 4);
    ref_report();
  endtask

  // ==========================================================================
  // Selection
  // ==========================================================================

  task automatic run_ref_test(input string name, output bit found);
    found = 1'b1;
    case (name)
      "pps_train":               test_pps_train();
      "pps_missing_then_early":  test_pps_missing_then_early();
      "pps_window_edges":        test_pps_window_edges();
      "pps_glitch":              test_pps_glitch();
      "pps_reanchor":            test_pps_reanchor();
      "pps_step_between_pulses": test_pps_step_between_pulses();
      "pps_near_edge":           test_pps_near_edge();
      "tdc_calibration":         test_tdc_calibration();
      "mailbox_sequence":        test_mailbox_sequence();
      "mailbox_overwrite":       test_mailbox_overwrite();
      "ref_reset":               test_ref_reset();
      "pps_default_period_in":   test_pps_default_period_in();
      default:                   found = 1'b0;
    endcase
  endtask
