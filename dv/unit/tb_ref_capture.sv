// ============================================================================
// tb_ref_capture.sv : reference capture unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb;
  import mtsu_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam real T_CLK = 1.74;
  localparam real T_HALF = 0.87;
  localparam int RATE_LEAD = 28;
  localparam int LOG_DEPTH = 64;
  localparam longint NS_SEC = 64'd1_000_000_000;
  localparam longint unsigned WATCHDOG = 64'd3_000_000;

  // reference settings of the test, all ns
  localparam int PERIOD = 20_000;
  localparam int WINDOW = 2_000;
  localparam int GUARD = 1_000;
  localparam int MIN_WIDTH = 100;
  localparam int REANCHOR = 3;
  localparam int GUARD_MIN = 64;

  // bounds, in time-base units of 2^-16 ns
  localparam longint EXACT_TOL = 1;
  localparam real TRUE_TOL_NS = 0.050;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                     clk;
  logic                     rst_n;
  logic                     pps_in;
  logic        [CODE_W-1:0] pps_code_in;
  ref_cfg_t                 ref_cfg;
  logic        [  NS_W-1:0] period;
  logic                     cal_start;
  logic                     cal_abort;
  mbx_req_t                 mbx;
  tod_t                     tod;
  logic        [RATE_W-1:0] rate_tb;
  logic                     pps_smp_valid;
  ref_sample_t              pps_smp;
  logic                     pps_smp_ready;
  logic                     mbx_smp_valid;
  ref_sample_t              mbx_smp;
  logic                     mbx_smp_ready;
  ref_stat_t                stat;
  ref_evt_t                 evt;

  initial begin
    clk = 1'b0;
    forever #(T_HALF) clk = ~clk;
  end

  mtsu_ref_capture u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .pps_in       (pps_in),
      .pps_code_in  (pps_code_in),
      .ref_cfg      (ref_cfg),
      .period       (period),
      .cal_start    (cal_start),
      .cal_abort    (cal_abort),
      .mbx          (mbx),
      .tod          (tod),
      .rate_tb      (rate_tb),
      .pps_smp_valid(pps_smp_valid),
      .pps_smp      (pps_smp),
      .pps_smp_ready(pps_smp_ready),
      .mbx_smp_valid(mbx_smp_valid),
      .mbx_smp      (mbx_smp),
      .mbx_smp_ready(mbx_smp_ready),
      .stat         (stat),
      .evt          (evt)
  );

  // ==========================================================================
  // Time-of-day bus
  // ==========================================================================

  // The time base keeps 40 fraction bits, of which the bus shows 16. A rate
  // set before edge c is applied from edge c + RATE_LEAD - 1 to the next,
  // and rate_tb shows R(n) with the bus that shows E(n). Time of day is the
  // time base plus the sum of steps, in whole nanoseconds.
  localparam longint unsigned RATE_NOM = 64'd1913166716271;  // 1.74 ns
  localparam longint unsigned RATE_LIMIT_MAX = 64'hFFFF_FFFF;

  logic            [      87:0] e_full;
  longint unsigned              edge_n;
  real                          t_edge;
  logic            [RATE_W-1:0] rate_log       [LOG_DEPTH];
  logic            [RATE_W-1:0] rate_next;
  longint                       step_sum;
  longint                       step_next;
  logic            [       15:0] epoch;

  function automatic logic [RATE_W-1:0] rate_at(input longint unsigned n);
    return rate_log[(n-RATE_LEAD)%LOG_DEPTH];
  endfunction

  function automatic tod_t make_tod(input logic [87:0] e, input longint steps,
                                    input logic [15:0] ep);
    tod_t   t;
    longint total;
    t.tb    = e[87:24];
    t.frac  = e[39:24];
    total   = longint'(e[87:40]) + steps;
    t.sec   = SEC_W'(total / NS_SEC);
    t.ns    = NS_W'(total % NS_SEC);
    t.epoch = ep;
    return t;
  endfunction

  initial begin
    e_full    = 88'd1_000_000 << 40;
    edge_n    = 0;
    t_edge    = 0.0;
    rate_next = RATE_W'(RATE_NOM);
    rate_tb   = RATE_W'(RATE_NOM);
    step_sum  = 64'd7_000_000_123;
    step_next = step_sum;
    epoch     = '0;
    for (int i = 0; i < LOG_DEPTH; i++) rate_log[i] = RATE_W'(RATE_NOM);
    tod = make_tod(e_full, step_sum, epoch);
  end

  always @(posedge clk) begin
    edge_n = edge_n + 1;
    t_edge = $realtime;
    rate_log[edge_n%LOG_DEPTH] = rate_next;
    e_full = e_full + 88'(rate_at(edge_n));
    if (step_next != step_sum) begin
      step_sum = step_next;
      epoch    = epoch + 1'b1;
    end
    rate_tb <= rate_at(edge_n + 1);
    tod     <= make_tod(e_full, step_sum, epoch);
  end

  // ==========================================================================
  // Converter model
  // ==========================================================================

  // bin c covers [bound[c], bound[c+1]) of the core period, d / T measured
  // from the PPS edge to the next rising clock edge
  real tdc_bound[257];

  task automatic tdc_ideal();
    for (int c = 0; c <= 256; c++) tdc_bound[c] = c / 256.0;
  endtask

  // widths 1 +- 0.45 bin, one sine period, so the middle codes are far off
  task automatic tdc_uneven();
    real w[256];
    real sum;
    sum = 0.0;
    for (int c = 0; c < 256; c++) begin
      w[c] = 1.0 + 0.45 * $sin(6.283185307179586 * (c + 0.5) / 256.0);
      sum += w[c];
    end
    tdc_bound[0] = 0.0;
    for (int c = 0; c < 256; c++) tdc_bound[c+1] = tdc_bound[c] + w[c] / sum;
    tdc_bound[256] = 1.0;
  endtask

  function automatic int code_of(input real x);
    int c;
    c = 0;
    while (c < 255 && tdc_bound[c+1] <= x) c++;
    return c;
  endfunction

  // table of the testbench, 16 fraction bits
  logic [CALF_W-1:0] table_f[256];

  task automatic table_ideal();
    for (int c = 0; c < 256; c++) table_f[c] = CALF_W'(((2 * c + 1) << 7));
  endtask

  // ==========================================================================
  // Pulse records
  // ==========================================================================

  typedef struct {
    real             t;
    int              code;
    logic [TB_W-1:0] e_n;
    logic [RATE_W-1:0] r_n;
    real             tb_true;
    logic [TB_W-1:0] cap;
  } edge_rec_t;

  // C from the table in force, rounded to the nearest time-base unit
  function automatic logic [TB_W-1:0] capture_of(input logic [TB_W-1:0] e_n,
                                                 input logic [RATE_W-1:0] r_n, input int code);
    longint unsigned prod;
    prod = longint'(table_f[code]) * longint'(r_n);
    return e_n - TB_W'((prod + (64'd1 << 39)) >> 40);
  endfunction

  // offset modulo the period, to the nearest multiple, ties to the lower
  function automatic longint wrap_units(input longint v);
    longint p;
    longint r;
    p = longint'(PERIOD) <<< 16;
    r = v % p;
    if (r < 0) r += p;
    if (2 * r > p) r -= p;
    return r;
  endfunction

  function automatic real wrap_real(input real v);
    real r;
    r = v - $floor(v / PERIOD) * PERIOD;
    if (2.0 * r > PERIOD) r -= PERIOD;
    return r;
  endfunction

  function automatic edge_rec_t edge_at(input real t);
    edge_rec_t       rec;
    real             t_n;
    logic [87:0]     e_next;
    logic [RATE_W-1:0] r_n;
    r_n         = rate_at(edge_n + 1);
    t_n         = t_edge + T_CLK;
    e_next      = e_full + 88'(r_n);
    rec.t       = t;
    rec.code    = code_of((t_n - t) / T_CLK);
    rec.e_n     = e_next[87:24];
    rec.r_n     = r_n;
    rec.tb_true = real'(e_full) / (2.0 ** 40) + (t - t_edge) / T_CLK * real'(r_n) / (2.0 ** 40);
    rec.cap     = capture_of(rec.e_n, r_n, rec.code);
    return rec;
  endfunction

  // ==========================================================================
  // Validation model
  // ==========================================================================

  // Expected behaviour of section 8 of the interface specification, with a
  // candidate whose captured instant lies in the window decided before the
  // window is declared missing.
  typedef struct {
    logic [TB_W-1:0] cap;
    longint          offset;
    real             offset_true;
    bit              reanchor;
    int              code;
    real             t;
    longint          steps;
  } expect_t;

  bit        m_en;
  bit        m_cal;
  int        m_cal_log2;
  int        m_cal_edges;
  int        m_hist     [256];
  bit        m_anchored;
  real       m_x;
  int        m_run;
  real       m_run_last;
  bit        m_cand;
  bit        m_glitch;
  bit        m_fell;
  real       m_cand_tb;
  edge_rec_t m_rec;
  expect_t   m_expect   [$];

  int        m_accept;
  int        m_missing;
  int        m_early;
  int        m_glitches;
  int        m_reanchor;
  int        m_cal_done;

  function automatic real guard_ns();
    return (GUARD < GUARD_MIN) ? GUARD_MIN : GUARD;
  endfunction

  function automatic real tb_now();
    return real'(e_full) / (2.0 ** 40);
  endfunction

  task automatic model_clear_anchor();
    m_anchored = 0;
    m_run      = 0;
  endtask

  task automatic model_reset();
    m_en       = 0;
    m_cal      = 0;
    m_cand     = 0;
    m_expect.delete();
    model_clear_anchor();
    table_ideal();
  endtask

  task automatic model_accept(input bit reanchor);
    expect_t ex;
    real     cap_ns;
    cap_ns         = real'(m_rec.cap) / 65536.0;
    ex.cap         = m_rec.cap;
    ex.offset      = wrap_units(longint'(m_rec.cap) + (step_sum <<< 16));
    ex.offset_true = wrap_real(m_rec.tb_true + real'(step_sum));
    ex.reanchor    = reanchor;
    ex.code        = m_rec.code;
    ex.t           = m_rec.t;
    ex.steps       = step_sum;
    m_expect.push_back(ex);
    m_accept++;
    if (reanchor) m_reanchor++;
    m_anchored = 1;
    m_x        = cap_ns + PERIOD;
    m_run      = 0;
  endtask

  task automatic model_decide();
    real cap_ns;
    m_cand = 0;
    cap_ns = real'(m_rec.cap) / 65536.0;
    if (m_glitch) begin
      m_glitches++;
    end else if (!m_anchored || (cap_ns - m_x <= WINDOW && m_x - cap_ns <= WINDOW)) begin
      model_accept(0);
    end else begin
      if (m_run > 0 && cap_ns - (m_run_last + PERIOD) <= WINDOW
          && (m_run_last + PERIOD) - cap_ns <= WINDOW) begin
        m_run++;
      end else begin
        m_run = 1;
      end
      m_run_last = cap_ns;
      if (m_run >= REANCHOR) model_accept(1);
      else m_early++;
    end
  endtask

  // Runs every cycle. The time-of-day step stands for the epoch in which a
  // decided pulse is converted, so steps are issued well after decisions.
  task automatic model_advance();
    real now;
    real due_decide;
    real due_missing;
    now = tb_now();
    forever begin
      due_decide  = m_cand ? m_cand_tb + guard_ns() : 1e300;
      due_missing = (m_en && m_anchored && !m_cal) ? m_x + WINDOW : 1e300;
      if (m_cand && real'(m_rec.cap) / 65536.0 <= m_x + WINDOW && due_decide <= now) begin
        model_decide();
      end else if (due_decide <= due_missing && due_decide <= now) begin
        model_decide();
      end else if (due_missing < due_decide && due_missing <= now) begin
        m_missing++;
        m_x += PERIOD;
      end else begin
        break;
      end
    end
  endtask

  task automatic model_rise(input edge_rec_t rec);
    if (m_cal) begin
      m_hist[rec.code]++;
      m_cal_edges++;
      if (m_cal_edges == (1 << m_cal_log2)) begin
        longint below;
        below = 0;
        for (int c = 0; c < 256; c++) begin
          longint v;
          v = ((2 * below + m_hist[c]) <<< 16) >>> (m_cal_log2 + 1);
          table_f[c] = (v > 65535) ? 16'hFFFF : CALF_W'(v);
          below += m_hist[c];
        end
        m_cal = 0;
        m_cal_done++;
        model_clear_anchor();
      end
    end else if (m_en) begin
      if (m_cand) begin
        m_glitch = 1;
      end else begin
        m_cand    = 1;
        m_glitch  = 0;
        m_fell    = 0;
        m_cand_tb = rec.tb_true;
        m_rec     = rec;
      end
    end
  endtask

  task automatic model_fall(input real tb_fall);
    if (m_cand && !m_fell) begin
      m_fell = 1;
      if (tb_fall - m_cand_tb < MIN_WIDTH) m_glitch = 1;
    end
  endtask

  always @(negedge clk) begin
    if (rst_n) model_advance();
  end

  // ==========================================================================
  // Stimulus helpers
  // ==========================================================================

  int              n_fail;
  longint unsigned cycle;
  int              n_moved;
  int              n_rate_pulses;

  task automatic fail(input string msg);
    $display("ERROR: %s (cycle %0d)", msg, cycle);
    n_fail++;
  endtask

  // Waits to an instant that is not on a clock edge, then drives a pulse.
  // The code follows half a period later, before the second clock edge.
  // An edge within 150 ps of a clock edge of either polarity may resolve on
  // the other side of it, so the pin moves by 200 ps across that edge at
  // random while the code and the expected values keep the true instant.
  task automatic pulse_at(input real t_rise, input real width);
    edge_rec_t rec;
    real       t;
    real       t_pin;
    real       to_next;
    real       from_last;
    t = t_rise;
    if (t < $realtime + 0.5) t = $realtime + 0.5;
    if ($floor(t * 1000.0 + 0.5) - 870.0 * $floor($floor(t * 1000.0 + 0.5) / 870.0) == 0.0) begin
      t = t + 0.003;
    end
    from_last  = t - T_HALF * $floor(t / T_HALF);
    to_next = T_HALF - from_last;
    t_pin  = t;
    if (to_next < 0.15 && $urandom_range(0, 1) == 1) begin
      t_pin = t + 0.2;
      n_moved++;
    end else if (from_last < 0.15 && $urandom_range(0, 1) == 1) begin
      t_pin = t - 0.2;
      n_moved++;
    end
    if (t_pin < t) begin
      #(t_pin - $realtime);
      pps_in = 1'b1;
      #(t - $realtime);
      rec = edge_at($realtime);
    end else begin
      #(t - $realtime);
      rec = edge_at($realtime);
      #(t_pin - $realtime);
      pps_in = 1'b1;
    end
    model_rise(rec);
    #(T_HALF);
    pps_code_in = CODE_W'(rec.code);
    #(width - T_HALF);
    pps_in = 1'b0;
    model_fall(tb_now());
  endtask

  // a pulse at a time-base instant, given in ns
  task automatic pulse_tb(input real tb_ns, input real width);
    pulse_at($realtime + (tb_ns - tb_now()) * T_CLK * (2.0 ** 40) / real'(rate_at(edge_n)), width);
  endtask

  // a pulse near a time-base instant, placed at an offset from the nearest
  // rising clock edge
  task automatic pulse_edge(input real tb_ns, input real offset, input real width);
    real t;
    t = $realtime + (tb_ns - tb_now()) * T_CLK * (2.0 ** 40) / real'(rate_at(edge_n));
    t = T_HALF + T_CLK * $floor((t - T_HALF) / T_CLK + 0.5) + offset;
    pulse_at(t, width);
  endtask

  // A pulse at phase x of the cycle before the edge n that follows the
  // time-base instant, with a change of the applied rate at edge n + lag, so
  // R(n + lag - 1) differs from R(n + lag).
  task automatic pulse_rate_change(input real tb_ns, input real x, input int lag,
                                   input logic [RATE_W-1:0] rate_new);
    real             t;
    longint unsigned n;
    longint unsigned set_edge;
    t        = $realtime + (tb_ns - tb_now()) * T_CLK * (2.0 ** 40) / real'(rate_at(edge_n));
    n        = edge_n + longint'($ceil((t - t_edge) / T_CLK));
    t        = t_edge + real'(n - edge_n) * T_CLK - x * T_CLK;
    set_edge = n + 64'(longint'(lag)) - 64'(RATE_LEAD);
    while (edge_n < set_edge) @(negedge clk);
    if (edge_n != set_edge) fail("rate change scheduled too late");
    rate_next = rate_new;
    pulse_at(t, 300.0);
    n_rate_pulses++;
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_tb(input real tb_ns);
    while (tb_now() < tb_ns) @(posedge clk);
  endtask

  function automatic real abs_real(input real v);
    return (v < 0.0) ? -v : v;
  endfunction

  function automatic real jitter(input real amount);
    int draw;
    draw = $urandom_range(0, 2000);
    return amount * (draw - 1000) / 1000.0;
  endfunction

  // ==========================================================================
  // Monitors
  // ==========================================================================

  int n_accept;
  int n_missing;
  int n_early;
  int n_glitch;
  int n_reanchor;
  int n_mbx_accept;
  int n_mbx_reject;
  int n_mbx_overwrite;
  int n_cal_done;
  int n_pps_samples;
  real worst_true;
  real latency_min;
  real latency_max;
  bit pps_valid_prev;

  // expected mailbox samples, in commit order, and the last one left waiting
  ref_sample_t mbx_expect[$];

  always @(negedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "watchdog");
    // A random initial clock can give a falling edge at time zero, before
    // the reset has been applied.
    if (!rst_n) begin
      if ($realtime > 0 && (pps_smp_valid || mbx_smp_valid || evt != '0 || stat != '0)) begin
        fail("outputs not cleared in reset");
      end
    end else begin
      n_accept        += int'(evt.accept);
      n_missing       += int'(evt.missing);
      n_early         += int'(evt.early);
      n_glitch        += int'(evt.glitch);
      n_reanchor      += int'(evt.reanchor);
      n_mbx_accept    += int'(evt.mbx_accept);
      n_mbx_reject    += int'(evt.mbx_reject);
      n_mbx_overwrite += int'(evt.mbx_overwrite);
      n_cal_done      += int'(evt.cal_done);

      if (evt.accept) begin
        if (m_expect.size() == 0) begin
          fail("accept event without an expected accept");
        end else if (evt.reanchor != m_expect[0].reanchor) begin
          fail("reanchor event does not match");
        end
      end

      // pulse to sample, in cycles beyond the guard time
      if (pps_smp_valid && !pps_valid_prev && m_expect.size() != 0) begin
        real lat;
        lat = ($realtime - m_expect[0].t - guard_ns()) / T_CLK;
        if (lat < latency_min) latency_min = lat;
        if (lat > latency_max) latency_max = lat;
      end
      pps_valid_prev = pps_smp_valid;

      // PPS samples against the expected accepts
      if (pps_smp_valid && pps_smp_ready) begin
        n_pps_samples++;
        if (m_expect.size() == 0) begin
          fail("PPS sample without an expected accept");
        end else begin
          expect_t ex;
          longint  diff;
          real     off_ns;
          ex     = m_expect.pop_front();
          diff   = longint'(pps_smp.tb) - longint'(ex.cap);
          off_ns = real'(longint'({{(64 - SOFS_W) {pps_smp.offset[SOFS_W-1]}}, pps_smp.offset})) / 65536.0;
          if (diff > EXACT_TOL || diff < -EXACT_TOL) begin
            fail($sformatf("captured instant %0d, expected %0d", pps_smp.tb, ex.cap));
          end
          // the offset follows from C exactly
          diff = longint'({{(64 - SOFS_W) {pps_smp.offset[SOFS_W-1]}}, pps_smp.offset})
                 - wrap_units(longint'(pps_smp.tb) + (ex.steps <<< 16));
          if (diff != 0) begin
            fail($sformatf("offset %0d, expected %0d", longint'(pps_smp.offset), ex.offset));
          end
          if (abs_real(off_ns - ex.offset_true) > worst_true) worst_true = abs_real(off_ns - ex.offset_true);
          if (abs_real(off_ns - ex.offset_true) > TRUE_TOL_NS) begin
            fail($sformatf("offset %f ns, true offset %f ns, code %0d table %0d", off_ns,
                           ex.offset_true, ex.code, table_f[ex.code]));
          end
          if (stat.offset != pps_smp.offset || stat.tb != pps_smp.tb) begin
            fail("status does not show the last accepted pulse");
          end
        end
      end

      if (mbx_smp_valid && mbx_smp_ready) begin
        if (mbx_expect.size() == 0) begin
          fail("mailbox sample without a commit");
        end else begin
          ref_sample_t ex;
          ex = mbx_expect.pop_front();
          if (mbx_smp != ex) fail("mailbox sample differs from its commit");
        end
      end
    end
  end

  // servo side: ready high three cycles in four
  always @(posedge clk) begin
    pps_smp_ready <= ($urandom_range(0, 3) != 0);
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  task automatic check_counts(input string where);
    $display("%0t %s: accept %0d missing %0d early %0d glitch %0d reanchor %0d cal %0d", $realtime,
             where, n_accept, n_missing, n_early, n_glitch, n_reanchor, n_cal_done);
    if (n_accept != m_accept || n_missing != m_missing || n_early != m_early
        || n_glitch != m_glitches || n_reanchor != m_reanchor || n_cal_done != m_cal_done) begin
      fail($sformatf(
           "%s: accept %0d/%0d missing %0d/%0d early %0d/%0d glitch %0d/%0d reanchor %0d/%0d cal %0d/%0d",
           where, n_accept, m_accept, n_missing, m_missing, n_early, m_early, n_glitch,
           m_glitches, n_reanchor, m_reanchor, n_cal_done, m_cal_done));
    end
    if (stat.anchored != m_anchored) fail($sformatf("%s: anchored %0b", where, stat.anchored));
    if (stat.run != RUN_W'(m_run)) fail($sformatf("%s: run %0d, expected %0d", where, stat.run, m_run));
  endtask

  task automatic expect_counts(input string where, input int acc, input int miss, input int early,
                               input int glitch, input int reanchor);
    if (m_accept != acc || m_missing != miss || m_early != early || m_glitches != glitch
        || m_reanchor != reanchor) begin
      fail($sformatf("%s: model counts %0d %0d %0d %0d %0d, scenario expects %0d %0d %0d %0d %0d",
                     where, m_accept, m_missing, m_early, m_glitches, m_reanchor, acc, miss, early,
                     glitch, reanchor));
    end
  endtask

  // decisions come a guard time after the pulse, samples a conversion later
  task automatic drain();
    wait_cycles(1200);
    if (m_expect.size() != 0) fail($sformatf("%0d accepted pulses gave no sample", m_expect.size()));
  endtask

  // ==========================================================================
  // Register-block side
  // ==========================================================================

  task automatic set_pps_en(input bit on);
    @(posedge clk);
    ref_cfg.pps_en <= on;
    m_en = on;
    if (!on) begin
      model_clear_anchor();
      m_cand = 0;
    end
  endtask

  task automatic start_cal(input int log2);
    @(posedge clk);
    cal_start <= 1'b1;
    ref_cfg.cal_log2 <= 5'(log2);
    @(posedge clk);
    cal_start <= 1'b0;
    m_cal       = 1;
    m_cal_log2  = log2;
    m_cal_edges = 0;
    m_cand      = 0;
    for (int c = 0; c < 256; c++) m_hist[c] = 0;
  endtask

  task automatic abort_cal();
    @(posedge clk);
    cal_abort <= 1'b1;
    @(posedge clk);
    cal_abort <= 1'b0;
    if (m_cal) begin
      m_cal = 0;
      model_clear_anchor();
    end
  endtask

  // Edges at stratified random phases, 40 to 70 cycles apart. The i-th of n
  // edges falls at phase (perm(i) + u) / n of the clock period.
  task automatic cal_edges(input int n, input real lo, input real hi);
    int perm[];
    perm = new[n];
    foreach (perm[i]) perm[i] = i;
    for (int i = n - 1; i > 0; i--) begin
      int j;
      int v;
      j       = $urandom_range(0, i);
      v       = perm[i];
      perm[i] = perm[j];
      perm[j] = v;
    end
    for (int i = 0; i < n; i++) begin
      real x;
      real t;
      wait_cycles($urandom_range(40, 70));
      #(0.1);
      x = lo + (hi - lo) * (perm[i] + $urandom_range(1, 999) / 1000.0) / n;
      t = t_edge + 2.0 * T_CLK - x * T_CLK;
      pulse_at(t, 8.0);
    end
  endtask

  task automatic mbx_commit(input int seq, input longint offset);
    @(posedge clk);
    mbx.commit <= 1'b1;
    mbx.seq    <= SEQ_W'(seq);
    mbx.offset <= SOFS_W'(offset);
    @(posedge clk);
    mbx.commit <= 1'b0;
  endtask

  always @(negedge clk) begin
    if (rst_n && mbx.commit && ref_cfg.mbx_en) begin
      mbx_expect_commit(mbx.seq, mbx.offset, tod.tb);
    end
  end

  int              mb_have_prev;
  int              mb_prev;
  int              mb_accept;
  int              mb_reject;
  int              mb_overwrite;

  task automatic mbx_expect_commit(input logic [SEQ_W-1:0] seq, input logic [SOFS_W-1:0] offset,
                                   input logic [TB_W-1:0] tb_at);
    bit ok;
    ok           = !mb_have_prev || (seq == SEQ_W'(mb_prev + 1));
    mb_have_prev = 1;
    mb_prev      = seq;
    if (ok) begin
      ref_sample_t s;
      mb_accept++;
      s.offset = offset;
      s.tb     = tb_at;
      if (mbx_expect.size() != 0 && !mbx_smp_ready) begin
        void'(mbx_expect.pop_back());
        mb_overwrite++;
      end
      mbx_expect.push_back(s);
    end else begin
      mb_reject++;
    end
  endtask

  // ==========================================================================
  // Reset
  // ==========================================================================

  task automatic core_reset(input int cycles);
    rst_n = 1'b0;
    model_reset();
    mbx_expect.delete();
    mb_have_prev = 0;
    n_accept = 0;
    n_missing = 0;
    n_early = 0;
    n_glitch = 0;
    n_reanchor = 0;
    n_cal_done = 0;
    n_mbx_accept = 0;
    n_mbx_reject = 0;
    n_mbx_overwrite = 0;
    m_accept = 0;
    m_missing = 0;
    m_early = 0;
    m_glitches = 0;
    m_reanchor = 0;
    m_cal_done = 0;
    mb_accept = 0;
    mb_reject = 0;
    mb_overwrite = 0;
    ref_cfg                  = REF_CFG_DEFAULT;
    ref_cfg.window           = WINDOW;
    ref_cfg.guard            = GUARD;
    ref_cfg.min_width        = MIN_WIDTH;
    ref_cfg.reanchor         = REANCHOR;
    cal_start                = 1'b0;
    cal_abort                = 1'b0;
    mbx                      = '0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  // a train of on-time pulses, one period apart from the last anchor
  real next_tb;

  task automatic train(input int n, input real jit);
    for (int i = 0; i < n; i++) begin
      pulse_tb(next_tb + jitter(jit), 300.0);
      next_tb += PERIOD;
    end
  endtask

  initial begin
    n_fail       = 0;
    n_moved      = 0;
    n_rate_pulses = 0;
    latency_min  = 1e9;
    latency_max  = 0.0;
    cycle        = 0;
    worst_true   = 0.0;
    pps_in       = 1'b0;
    pps_code_in  = '0;
    period       = NS_W'(PERIOD);
    mbx_smp_ready <= 1'b1;
    tdc_ideal();
    core_reset(10);
    wait_cycles(50);

    // clean train
    set_pps_en(1);
    next_tb = tb_now() + 3000.0;
    train(6, 50.0);
    wait_tb(next_tb - PERIOD + 2 * GUARD);
    drain();
    check_counts("clean train");
    expect_counts("clean train", 6, 0, 0, 0, 0);

    // one pulse missing, then the train resumes on the kept anchor
    next_tb += PERIOD;
    train(2, 50.0);
    drain();
    check_counts("missing");
    expect_counts("missing", 8, 1, 0, 0, 0);

    // early pulse at half a period, a short glitch, a double pulse
    pulse_tb(next_tb - PERIOD / 2, 300.0);
    train(1, 20.0);
    pulse_tb(next_tb - PERIOD * 0.7, 40.0);
    pulse_tb(next_tb - PERIOD * 0.4, 200.0);
    pulse_tb(next_tb - PERIOD * 0.4 + 500.0, 200.0);
    train(1, 20.0);
    drain();
    check_counts("early and glitches");
    expect_counts("early and glitches", 10, 1, 1, 2, 0);

    // a glitch in place of the pulse gives a glitch and a missing pulse
    pulse_tb(next_tb, 30.0);
    next_tb += PERIOD;
    train(1, 20.0);
    drain();
    check_counts("glitch on time");
    expect_counts("glitch on time", 11, 2, 1, 3, 0);

    // steps of the time of day between pulses leave validation alone
    wait_tb(next_tb - PERIOD / 2);
    step_next = step_sum + 64'd3_000_123;
    train(1, 20.0);
    wait_tb(next_tb - PERIOD / 2);
    step_next = step_sum - 64'd1_000_000_777;
    train(2, 20.0);

    // a step between a pulse and its conversion counts in the new epoch
    pulse_tb(next_tb, 300.0);
    next_tb += PERIOD;
    wait_cycles(100);
    step_next = step_sum + 64'd12_345;
    train(1, 20.0);
    drain();
    check_counts("steps");
    expect_counts("steps", 16, 2, 1, 3, 0);

    // 50 ppm fast, with the edge phase swept across the cycle
    wait_tb(next_tb - PERIOD / 2);
    rate_next = RATE_W'(RATE_NOM + RATE_NOM / 20000);
    for (int i = 0; i < 8; i++) begin
      pulse_tb(next_tb + i * 0.2175 + jitter(0.1), 300.0);
      next_tb += PERIOD;
    end
    drain();
    check_counts("rate");
    expect_counts("rate", 24, 2, 1, 3, 0);

    // edges within 120 ps of either clock edge, on both sides
    rate_next = RATE_W'(RATE_NOM);
    wait_tb(next_tb - PERIOD / 2);
    for (int i = 0; i < 16; i++) begin
      real side;
      side = (i % 2 == 0) ? -0.12 : 0.12;
      pulse_edge(next_tb, side * (i % 4 + 1) / 4.0 + ((i / 4) % 2) * T_HALF, 300.0);
      next_tb += PERIOD;
    end
    drain();
    check_counts("near edges");
    expect_counts("near edges", 40, 2, 1, 3, 0);

    // phase jump of 5 us: missing and early until the K-th moves the anchor
    next_tb += 5000.0;
    train(5, 20.0);
    drain();
    check_counts("phase jump");
    expect_counts("phase jump", 43, 5, 3, 3, 1);

    // PPS_EN clear drops the anchor, and the next pulse anchors again
    set_pps_en(0);
    wait_cycles(10);
    if (stat.anchored) fail("anchor kept with PPS_EN clear");
    train(1, 20.0);
    set_pps_en(1);
    next_tb += 7000.0;
    train(2, 20.0);
    drain();
    check_counts("enable");
    expect_counts("enable", 45, 5, 3, 3, 1);

    // a calibration aborted keeps the ideal table and drops the anchor
    start_cal(10);
    cal_edges(100, 0.0, 1.0);
    abort_cal();
    wait_cycles(20);
    if (stat.cal_valid || stat.cal_busy || stat.anchored) fail("abort left the unit calibrating");
    next_tb = tb_now() + 3000.0;
    train(3, 20.0);
    drain();
    check_counts("abort");

    // uneven bins, a calibration restarted part way with a skewed histogram
    tdc_uneven();
    start_cal(10);
    cal_edges(300, 0.1, 0.3);
    start_cal(10);
    if (!stat.cal_busy) fail("calibration not busy");
    cal_edges(1024, 0.0, 1.0);
    wait_cycles(400);
    if (!stat.cal_valid || stat.cal_busy) fail("calibration did not complete");
    check_counts("calibration");

    // pulses over the whole cycle with the calibrated table
    next_tb = tb_now() + 3000.0;
    for (int i = 0; i < 12; i++) begin
      pulse_tb(next_tb + i * 0.145 + jitter(0.05), 300.0);
      next_tb += PERIOD;
    end
    drain();
    check_counts("calibrated");

    // mailbox: 5, 6, 8, 9, 9, 10 with 8 and the second 9 rejected
    @(posedge clk);
    ref_cfg.mbx_en <= 1'b1;
    mbx_commit(5, 48'sd1000);
    mbx_commit(6, -48'sd2000);
    mbx_commit(8, 48'sd3000);
    mbx_commit(9, -48'sd4000);
    mbx_commit(9, 48'sd5000);
    mbx_commit(10, 48'sd6000);
    wait_cycles(5);
    if (mb_accept != 4 || mb_reject != 2) fail("mailbox model counts");

    // two commits with the servo busy: the second replaces the first
    mbx_smp_ready <= 1'b0;
    mbx_commit(11, 48'sd7000);
    mbx_commit(12, 48'sd8000);
    wait_cycles(3);
    mbx_smp_ready <= 1'b1;

    // EN clear ignores a commit, and the first after EN is set is accepted
    @(posedge clk);
    ref_cfg.mbx_en <= 1'b0;
    mb_have_prev = 0;
    mbx_commit(13, 48'sd9000);
    @(posedge clk);
    ref_cfg.mbx_en <= 1'b1;
    mbx_commit(3, -48'sd10000);
    mbx_commit(4, 48'sd11000);
    wait_cycles(10);
    if (n_mbx_accept != mb_accept || n_mbx_reject != mb_reject || n_mbx_overwrite != mb_overwrite
        || mb_accept != 8 || mb_reject != 2 || mb_overwrite != 1) begin
      fail($sformatf("mailbox: accept %0d/%0d reject %0d/%0d overwrite %0d/%0d", n_mbx_accept,
                     mb_accept, n_mbx_reject, mb_reject, n_mbx_overwrite, mb_overwrite));
    end
    if (mbx_expect.size() != 0) fail("mailbox samples not delivered");

    // core reset with a candidate open, then a train from scratch
    next_tb = tb_now() + 3000.0;
    train(2, 20.0);
    pulse_tb(next_tb, 300.0);
    wait_cycles(100);
    core_reset(7);
    if (stat.cal_valid) fail("calibration kept through reset");
    tdc_ideal();
    wait_cycles(20);
    set_pps_en(1);
    next_tb = tb_now() + 3000.0;
    train(3, 20.0);
    drain();
    check_counts("reset in train");
    expect_counts("reset in train", 3, 0, 0, 0, 0);

    // core reset in a calibration, and the ideal table after it
    start_cal(10);
    cal_edges(200, 0.0, 1.0);
    core_reset(5);
    wait_cycles(20);
    if (stat.cal_busy || stat.cal_valid) fail("calibration survived reset");
    set_pps_en(1);
    next_tb = tb_now() + 3000.0;
    train(3, 20.0);
    drain();
    check_counts("reset in calibration");
    expect_counts("reset in calibration", 3, 0, 0, 0, 0);

    // Changes across the largest rate limit at the edges around a pulse on
    // each path. The capture must use R(n - 1) exactly.
    for (int lag = -2; lag <= 1; lag++) begin
      for (int p = 0; p < 4; p++) begin
        real phase;
        logic [RATE_W-1:0] rate_new;
        phase    = 0.12 + 0.76 * p / 3.0;
        rate_new = (n_rate_pulses % 2 == 0) ? RATE_W'(RATE_NOM + RATE_LIMIT_MAX)
                                             : RATE_W'(RATE_NOM - RATE_LIMIT_MAX);
        pulse_rate_change(next_tb, phase + jitter(0.04), lag, rate_new);
        next_tb += PERIOD;
      end
    end
    drain();
    rate_next = RATE_W'(RATE_NOM);
    check_counts("rate changes at pulses");
    expect_counts("rate changes at pulses", 19, 0, 0, 0, 0);

    // a mailbox commit in the first cycle after a reset
    core_reset(5);
    ref_cfg.mbx_en = 1'b1;
    mbx_commit(77, -48'sd123456);
    wait_cycles(5);
    if (n_mbx_accept != 1 || mb_accept != 1 || mbx_expect.size() != 0) begin
      fail("commit in the first cycle after reset");
    end

    $display("worst captured offset against the true instant: %0.1f ps, %0d edges moved",
             worst_true * 1000.0, n_moved);
    $display("sample after the guard time: %0.1f to %0.1f cycles", latency_min, latency_max);
    if (n_fail == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", n_fail);
    end
    $finish;
  end

endmodule
