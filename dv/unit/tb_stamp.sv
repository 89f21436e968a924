// ============================================================================
// tb_stamp.sv : unit testbench for the stamp calculator
// ============================================================================

`timescale 1ns / 1fs

module tb;
  import mtsu_pkg::*;

  typedef logic signed [127:0] big_t;

  // ==========================================================================
  // Model constants
  // ==========================================================================

  localparam real UI_NS = 1.0 / 25.78125;
  localparam real PPM = 87.0;
  localparam real BLOCK_NS = 12.8;
  localparam real AGG_NS = 0.64;
  localparam real BIT_NS = AGG_NS / 66.0;
  localparam real CHUNK_NS = 2.56;
  localparam real SYNC_NS = 3.5;
  localparam real DELIVER_NS = 180.0;
  localparam real MAX_SKEW = 64.0 * 12.8;
  localparam int INTERVAL = 40;
  localparam int STAMP_LAT = 24;
  localparam int CONV_AT = 10;
  localparam int HIST_LAG = 2;
  localparam int SET_WIN = 64;
  localparam int CHECK_TOL = 4;
  localparam int DEPTH_TOL = 4;
  localparam int CHUNK_TOL = 20;
  localparam int CW_INTERVAL = INTERVAL / 4;
  localparam int LANE_CW_BITS = CW_BITS / FEC_LANES;
  localparam longint TOL_UNITS = 131;
  localparam int MAX_CYC = 44000;
  localparam big_t NS_WRAP = 128'sd65536000000000;
  localparam real TB_SCALE = 65536.0;
  localparam real PERIOD_NS = real'(RATE_NOMINAL) / (2.0 ** 40);
  localparam real WINDOW_NS = (2.0 ** (AGE_WIN_W + 16)) / TB_SCALE;
  localparam real EDGE_EPS = 4.0 / TB_SCALE;
  localparam longint RATE_LIMIT = 64'hFFFF_FFFF;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;

  // a falling edge on the reset clears the design before the first clock
  initial begin
    rst_n = 1'b1;
    #0.1 rst_n = 1'b0;
  end

  always #0.869565 clk = ~clk;

  port_cfg_t                             port_cfg;
  tod_t                                  tod;
  rate_hist_t                            hist;
  trk_t       [    LANES-1:0]            trk;
  logic       [    LANES-1:0]            trk_reacq;
  logic                                  aligned;
  logic                                  fault;
  logic                                  fec_mode;
  logic                                  restart;
  logic                                  start_valid;
  start_rec_t                            start;
  logic                                  mrk_valid;
  mrk_word_t                             mrk;
  logic                                  stamp_valid;
  stamp_t                                stamp;
  logic                                  zstep_req;
  logic                                  offsets_valid;
  logic       [PCS_LANES-1:0][OFS_W-1:0] offset;
  logic                                  stamp_invalid;

  mtsu_stamp u_dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .port_cfg     (port_cfg),
    .hist         (hist),
    .trk          (trk),
    .trk_reacq    (trk_reacq),
    .aligned      (aligned),
    .fault        (fault),
    .fec_mode     (fec_mode),
    .restart      (restart),
    .start_valid  (start_valid),
    .start        (start),
    .mrk_valid    (mrk_valid),
    .mrk          (mrk),
    .stamp_valid  (stamp_valid),
    .stamp        (stamp),
    .zstep_req    (zstep_req),
    .offsets_valid(offsets_valid),
    .offset       (offset),
    .stamp_invalid(stamp_invalid)
  );

  // ==========================================================================
  // Scenario knobs, written at the falling edge
  // ==========================================================================

  real                         start_prob = 0.0;
  logic                        aligned_set = 1'b1;
  logic                        req_fault = 1'b0;
  logic                        req_restart = 1'b0;
  logic                        mid_fault_done = 1'b0;
  int                          req_reacq = -1;
  logic                        req_step = 1'b0;
  big_t                        step_amount = '0;
  int                          bump_lane = -1;
  int                          bump_blocks = 0;
  int                          perr_word = -1;
  logic                        bad_depth = 1'b0;
  logic                        bad_fault = 1'b0;
  logic                        future_start = 1'b0;
  int                          reset_left = 10;
  logic                        wild_start = 1'b0;
  int                          wild_kind = 0;
  real                         wild_shift_ns = 0.0;
  logic                        double_round = 1'b0;
  logic                        fec_set = 1'b0;
  int                          perr_lane = -1;
  logic                        edge_pos = 1'b0;
  longint                      extra_round = -1;
  logic                        lane_acq            [       LANES];
  logic                        lane_deg            [       LANES];
  logic signed     [OFS_W-1:0] cfg_latency = '0;
  logic signed     [OFS_W-1:0] cfg_asym = '0;

  // ==========================================================================
  // Time base, time of day and epochs
  // ==========================================================================

  longint                      cyc = 0;
  logic            [     87:0] n40;
  logic            [     87:0] e40;
  logic            [     87:0] e40_hist            [MAX_CYC + 64];
  logic            [RATE_W-1:0] rate_hist          [MAX_CYC + 64];
  rate_hist_t                  hist_rec            [MAX_CYC + 64];
  longint                      chg_edge            [           $];
  logic            [RATE_W-1:0] rate_now = RATE_NOMINAL;
  int                          rate_mode = 0;
  longint                      rate_next = 100;
  int                          burst_left = 0;
  longint unsigned             origin_tb;
  real                         t_now;
  int                          epoch;
  big_t                        tod_off             [int];
  longint                      lat_e               [int];
  longint                      asym_e              [int];
  int                          epoch_hist          [MAX_CYC + 64];
  longint                      sec_hist            [MAX_CYC + 64];
  longint                      zstep_due = -1;
  logic signed     [OFS_W-1:0] req_lat_model;
  logic signed     [OFS_W-1:0] req_asym_model;
  logic                        pend_model;
  logic                        active_prev = 1'b0;
  longint                      zstep_expect        [           $];
  logic                        epoch_fixed         [int];
  logic                        boundary_epoch      [int];
  longint                      pend_cycle = -1;

  function automatic real time_of(input logic [87:0] e);
    return real'(longint'(e - (88'(origin_tb) << 24))) / (2.0 ** 40);
  endfunction

  function automatic longint to_units(input real ns);
    return longint'(ns * TB_SCALE);
  endfunction

  // ==========================================================================
  // Rate history model
  // ==========================================================================

  function automatic logic [RHO_W-1:0] rho_of(input logic [RATE_W-1:0] r);
    return RHO_W'((big_t'(r) <<< RHO_FRAC_W) / big_t'(RATE_NOMINAL));
  endfunction

  function automatic logic [OFS_W-1:0] nom_of(input longint c);
    logic [87:0] n;
    n = (88'(origin_tb) << 24) + 88'(c) * 88'(RATE_NOMINAL);
    return n[24+:OFS_W];
  endfunction

  function automatic logic in_window(input longint c, input longint b);
    return (big_t'(c - b) * big_t'(RATE_NOMINAL)) < (big_t'(1) <<< (AGE_WIN_W + 16 + 24));
  endfunction

  function automatic logic [RATE_W-1:0] draw_rate();
    longint d;
    case ($urandom % 4)
      0:       d = RATE_LIMIT;
      1:       d = -RATE_LIMIT;
      default: d = ($urandom % 2 == 0) ? longint'($urandom) : -longint'($urandom);
    endcase
    return RATE_W'(longint'(RATE_NOMINAL) + d);
  endfunction

  // R(cyc), the advance from this edge to the next one
  task automatic next_rate();
    if (rate_next >= 0 && cyc >= rate_next) begin
      rate_now = draw_rate();
      case (rate_mode)
        1: rate_next = cyc + 20 + longint'($urandom % 280);
        2: begin
          if (burst_left > 0) begin
            burst_left--;
            rate_next = cyc + 1 + longint'($urandom % 16);
          end else begin
            burst_left = 4 + int'($urandom % 4);
            rate_next  = cyc + 400 + longint'($urandom % 400);
          end
        end
        default: rate_next = -1;
      endcase
    end
    rate_hist[cyc] = rate_now;
    if (rate_now != rate_hist[cyc-1]) chg_edge.push_back(cyc);
  endtask

  // set for edge c, written from the design description of the history
  task automatic build_hist(input longint c, input tod_t t);
    rate_hist_t h;
    int         found;
    h       = '0;
    h.tod   = t;
    h.rate  = rate_hist[c];
    h.nom   = nom_of(c);
    h.rho   = rho_of(rate_hist[c-1]);
    found   = 0;
    for (int i = chg_edge.size() - 1; i >= 0 && found <= RATE_SEGS; i--) begin
      longint b;
      b = chg_edge[i];
      if (b <= c) begin
        if (found < RATE_SEGS) begin
          h.seg[found].valid = in_window(c, b);
          h.seg[found].nom   = nom_of(b);
          h.seg[found].tb    = e40_hist[b][24+:OFS_W];
          h.seg[found].rho   = rho_of(rate_hist[b-1]);
        end else begin
          h.horizon_valid = in_window(c, b);
          h.horizon       = nom_of(b);
        end
        found++;
      end
    end
    hist_rec[c] = h;
  endtask

  // time base at an instant x (ns from the origin), integrated edge by edge
  function automatic big_t base_of(input real x_ns);
    longint c;
    real    f;
    real    low;
    c   = longint'($floor(x_ns / PERIOD_NS));
    f   = x_ns / PERIOD_NS - real'(c);
    low = real'(e40_hist[c][23:0]) + f * real'(rate_hist[c]);
    return big_t'(e40_hist[c] >> 24) + big_t'(longint'(low / (2.0 ** 24)));
  endfunction

  // rate rules of a start at x converted with the set of edge n: 0 valid,
  // 1 invalid, 2 either because x lies within EDGE_EPS of a boundary
  function automatic int rate_rule(input real x_ns, input longint n);
    real edge_ns;
    int  strict;
    int  loose;
    edge_ns = real'(n) * PERIOD_NS;
    if (x_ns > edge_ns + EDGE_EPS || edge_ns - x_ns >= WINDOW_NS + EDGE_EPS) return 1;
    strict = 0;
    loose  = 0;
    for (int i = chg_edge.size() - 1; i >= 0; i--) begin
      real b_ns;
      b_ns = real'(chg_edge[i]) * PERIOD_NS;
      if (b_ns <= x_ns - EDGE_EPS) break;
      if (chg_edge[i] <= n) begin
        loose++;
        if (b_ns > x_ns + EDGE_EPS) strict++;
      end
    end
    if (strict > RATE_SEGS) return 1;
    if (x_ns > edge_ns - EDGE_EPS || edge_ns - x_ns >= WINDOW_NS - EDGE_EPS || loose > RATE_SEGS)
      return 2;
    return 0;
  endfunction

  // changes between x and edge n, and whether one lies within a cycle on
  // either side of x
  task automatic rate_cover(input real x_ns, input longint n, output int across,
                            output logic near_before, output logic near_after);
    across      = 0;
    near_before = 1'b0;
    near_after  = 1'b0;
    foreach (chg_edge[i]) begin
      real b_ns;
      b_ns = real'(chg_edge[i]) * PERIOD_NS;
      if (chg_edge[i] <= n) begin
        if (b_ns > x_ns) across++;
        if (b_ns > x_ns && b_ns - x_ns < PERIOD_NS) near_before = 1'b1;
        if (b_ns < x_ns && x_ns - b_ns < PERIOD_NS) near_after = 1'b1;
      end
    end
  endtask

  // ==========================================================================
  // Lanes and PCS lanes
  // ==========================================================================

  real    ui_p           [    LANES];
  real    phase_p        [    LANES];
  int     perm           [PCS_LANES];
  longint xbase          [PCS_LANES];
  longint next_round = 0;

  function automatic real lane_time(input int k, input longint b);
    int p;
    p = perm[k];
    return phase_p[p] + real'(xbase[k] + 330 * b) * ui_p[p];
  endfunction

  function automatic tag_t lane_tag(input int k, input longint b);
    longint x;
    longint c;
    tag_t   t;
    x = xbase[k] + 330 * b;
    c = x / 64;
    t.cycle = CYCLE_W'(c);
    t.bit_ofs = BITOFS_W'(x - 64 * c);
    return t;
  endfunction

  function automatic int lane_depth(input int k, input longint b);
    real latest;
    latest = lane_time(0, b);
    for (int i = 1; i < PCS_LANES; i++) begin
      if (lane_time(i, b) > latest) latest = lane_time(i, b);
    end
    // the front end spreads lane latency by up to about two blocks
    return 1 + int'($floor((latest - lane_time(k, b)) / BLOCK_NS)) + int'($urandom % 3);
  endfunction

  function automatic real round_wire(input longint b);
    real earliest;
    earliest = lane_time(0, b);
    for (int i = 1; i < PCS_LANES; i++) begin
      if (lane_time(i, b) < earliest) earliest = lane_time(i, b);
    end
    return earliest;
  endfunction

  task automatic place_lanes(input longint b);
    int order[$];
    for (int k = 0; k < PCS_LANES; k++) order.push_back(k);
    order.shuffle();
    for (int k = 0; k < PCS_LANES; k++) perm[order[k]] = k % LANES;
    for (int k = 0; k < PCS_LANES; k++) begin
      real target;
      int  p;
      p        = perm[k];
      target   = t_now + 40.0 + real'($urandom % 100000) / 100000.0 * MAX_SKEW;
      xbase[k] = longint'($floor((target - phase_p[p]) / ui_p[p])) - 330 * b;
    end
  endtask

  // ==========================================================================
  // FEC lanes in RS-FEC mode
  // ==========================================================================

  // fbase holds the lane bit of codeword 0, chunk 0 of each FEC lane
  int     fperm    [FEC_LANES];
  longint fbase    [FEC_LANES];
  longint next_cw = 0;

  function automatic real fec_time(input int x, input longint c);
    int p;
    p = fperm[x];
    return phase_p[p] + real'(fbase[x] + LANE_CW_BITS * c) * ui_p[p];
  endfunction

  function automatic tag_t fec_tag(input int x, input longint c);
    longint q;
    longint cycle;
    tag_t   t;
    q = fbase[x] + LANE_CW_BITS * c;
    cycle = q / 64;
    t.cycle = CYCLE_W'(cycle);
    t.bit_ofs = BITOFS_W'(q - 64 * cycle);
    return t;
  endfunction

  // ring depth in chunks, spread by up to seven chunks
  function automatic int fec_depth(input int x, input longint c);
    real latest;
    latest = fec_time(0, c);
    for (int i = 1; i < FEC_LANES; i++) begin
      if (fec_time(i, c) > latest) latest = fec_time(i, c);
    end
    return 1 + int'($floor((latest - fec_time(x, c)) / CHUNK_NS)) + int'($urandom % 8);
  endfunction

  function automatic real cw_wire(input longint c);
    real earliest;
    earliest = fec_time(0, c);
    for (int i = 1; i < FEC_LANES; i++) begin
      if (fec_time(i, c) < earliest) earliest = fec_time(i, c);
    end
    return earliest;
  endfunction

  task automatic place_fec(input longint c);
    int order[$];
    for (int x = 0; x < FEC_LANES; x++) order.push_back(x);
    order.shuffle();
    for (int x = 0; x < FEC_LANES; x++) begin
      real target;
      int  p;
      fperm[x] = order[x];
      p        = fperm[x];
      target   = t_now + 40.0 + real'($urandom % 100000) / 100000.0 * MAX_SKEW;
      fbase[x] = longint'($floor((target - phase_p[p]) / ui_p[p])) - LANE_CW_BITS * c;
    end
  endtask

  // ==========================================================================
  // Reference offset sets: index 0 in force, index 1 pending
  // ==========================================================================

  logic    set_present          [        2];
  status_e set_status           [        2];
  real     set_off              [        2] [PCS_LANES];
  logic    set_chk              [        2] [PCS_LANES];
  int      set_dep              [        2] [PCS_LANES];
  logic    pend_valid = 1'b0;
  logic    pend_complete = 1'b0;
  longint  pend_first;
  longint  pend_last;
  int      starts_since = 0;
  int      rounds_done = 0;

  // staged set of the round being queued
  status_e stage_status;
  real     stage_off            [PCS_LANES];
  logic    stage_chk            [PCS_LANES];
  int      stage_dep            [PCS_LANES];

  function automatic status_e worse(input status_e a, input status_e b);
    return (a < b) ? a : b;
  endfunction

  function automatic status_e trk_status(input int p);
    if (!lane_acq[p]) return STAT_INVALID;
    if (lane_deg[p]) return STAT_DEGRADED;
    return STAT_VALID;
  endfunction

  // ==========================================================================
  // Record queues
  // ==========================================================================

  // Unpacked, because Verilator miscompiled field writes of the packed
  // record once a narrow field straddled a 32-bit word.
  typedef struct {
    longint     due;
    logic       marker;
    logic [2:0] word;
    logic [4:0] lane;
    longint     round;
    logic       perr;
    logic [1:0] perr_blk;
    logic       wild;
    logic       fec;
    logic [12:0] pos;
    logic [9:0] depth;
  } item_t;

  item_t                              start_q    [$];
  item_t                              mrk_q      [$];
  logic  [PCS_LANES-1:0][DEPTH_W-1:0] round_depth[longint];
  tag_t  [PCS_LANES-1:0]              round_tag  [longint];
  logic  [FEC_LANES-1:0][CDEPTH_W-1:0] cw_depth   [longint];
  tag_t  [FEC_LANES-1:0]              cw_tag     [longint];

  typedef struct {
    longint           cyc;
    logic             future;
    logic             wild;
    logic             check_fail;
    logic             fec;
    logic             fec_fault;
    logic             set_bad;
    logic             edge_pos;
    logic [1:0]       phys;
    logic [15:0]      num;
    logic [1:0]       ncand;
    logic [1:0][1:0]  cand_status;
    logic [1:0][63:0] cand_x;
  } exp_t;

  // start instants are kept in units of 2^-32 ns from the origin
  localparam real X_SCALE = 2.0 ** 32;

  exp_t   exp_q               [$];
  exp_t   fresh;
  logic   fresh_valid = 1'b0;
  logic   wild_next = 1'b0;
  longint clear_q             [$];
  int     num_ctr = 0;

  // ==========================================================================
  // Results
  // ==========================================================================

  int     n_stamps = 0;
  int     n_valid = 0;
  int     n_degraded = 0;
  int     n_invalid = 0;
  int     n_borrow = 0;
  int     n_carry = 0;
  int     n_edge_borrow = 0;
  int     n_edge_carry = 0;
  int     n_boundary = 0;
  int     n_epochs = 0;
  int     n_zstep = 0;
  int     n_ofs_chk = 0;
  int     n_future = 0;
  int     n_check_invalid = 0;
  int     n_across = 0;
  int     n_near_before = 0;
  int     n_near_after = 0;
  int     n_horizon = 0;
  int     n_outside = 0;
  int     n_ahead = 0;
  int     n_wild = 0;
  int     n_fec_valid = 0;
  int     n_fec_invalid = 0;
  int     n_fec_fault = 0;
  int     n_fec_set_bad = 0;
  int     n_fec_edge = 0;
  int     n_fec_sets = 0;
  int     n_mode_clear = 0;
  int     n_restart_clear = 0;
  longint max_err_fec = 0;
  int     errors = 0;
  longint max_err = 0;
  int     last_epoch = -1;
  big_t   last_total;

  task automatic fail(input string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cyc, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // ==========================================================================
  // Output checks
  // ==========================================================================

  function automatic logic poisoned(input longint s);
    foreach (clear_q[i]) begin
      if (clear_q[i] >= s && clear_q[i] <= s + STAMP_LAT - 1) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic check_stamp();
    exp_t    e;
    big_t    total;
    big_t    expect_total;
    big_t    diff;
    logic    matched;
    int      ep;
    status_e want;
    longint  conv;
    int      rule;
    int      hit;
    real     x_ns;

    n_stamps++;
    if (exp_q.size() == 0) begin
      fail("stamp without a start");
      return;
    end
    e = exp_q.pop_front();
    if (stamp.num != e.num) fail($sformatf("stamp number %0d, expected %0d", stamp.num, e.num));
    if (cyc != e.cyc + STAMP_LAT) fail($sformatf("stamp latency %0d", cyc - e.cyc));
    if (stamp_invalid != (stamp.status == STAT_INVALID)) fail("stamp_invalid mismatch");
    ep   = int'(stamp.epoch);
    conv = e.cyc + CONV_AT - HIST_LAG;
    if (ep != epoch_hist[conv]) begin
      fail($sformatf("epoch %0d, set of edge %0d has %0d", ep, conv, epoch_hist[conv]));
    end

    case (stamp.status)
      STAT_VALID:    n_valid++;
      STAT_DEGRADED: n_degraded++;
      default:       n_invalid++;
    endcase

    if (poisoned(e.cyc)) begin
      if (stamp.status != STAT_INVALID) fail("stamp in flight at a clear is not invalid");
      return;
    end

    total   = big_t'(stamp.sec) * NS_WRAP + big_t'({stamp.ns, stamp.frac});
    matched = 1'b0;
    hit     = 0;
    for (int i = 0; i < int'(e.ncand); i++) begin
      want = status_e'(e.cand_status[i]);
      x_ns = real'($signed(e.cand_x[i])) / X_SCALE;
      rule = (want == STAT_INVALID) ? 0 : rate_rule(x_ns, conv);
      if (rule == 1 || (rule == 2 && stamp.status == STAT_INVALID)) want = STAT_INVALID;
      if (stamp.status == want) begin
        if (want == STAT_INVALID) begin
          matched = 1'b1;
          if (status_e'(e.cand_status[i]) != STAT_INVALID && rule == 1) begin
            int across;
            logic nb;
            logic na;
            rate_cover(x_ns, conv, across, nb, na);
            if (x_ns > real'(conv) * PERIOD_NS) n_ahead++;
            else if (real'(conv) * PERIOD_NS - x_ns >= WINDOW_NS) n_outside++;
            else if (across > RATE_SEGS) n_horizon++;
          end
        end else begin
          expect_total = tod_off[ep] + base_of(x_ns) - lat_e[ep] - asym_e[ep];
          diff = total - expect_total;
          if (diff < 0) diff = -diff;
          if (diff <= TOL_UNITS) begin
            matched = 1'b1;
            hit     = i;
            if (longint'(diff) > max_err) max_err = longint'(diff);
            if (e.fec && longint'(diff) > max_err_fec) max_err_fec = longint'(diff);
          end else begin
            $display("  num %0d candidate %0d off by %0d units", e.num, i, diff);
          end
        end
      end
    end
    if (!matched) begin
      fail($sformatf(
           "stamp %0d status %s matches no reference (candidates %0d, %0d %0d) start cycle %0d",
           e.num,
           stamp.status.name(),
           e.ncand,
           e.cand_status[0],
           e.cand_status[1],
           e.cyc
           ));
      return;
    end

    if (e.fec) begin
      if (stamp.status != STAT_INVALID) n_fec_valid++;
      else n_fec_invalid++;
      if (e.fec_fault && stamp.status == STAT_INVALID) n_fec_fault++;
      if (e.set_bad && stamp.status == STAT_INVALID) n_fec_set_bad++;
      if (e.edge_pos && stamp.status != STAT_INVALID) n_fec_edge++;
    end
    if (stamp.status != STAT_INVALID && boundary_epoch.exists(ep)) n_boundary++;
    if (stamp.status != STAT_INVALID && e.future) n_future++;
    if (e.check_fail && stamp.status == STAT_INVALID) n_check_invalid++;
    if (e.wild) n_wild++;
    if (stamp.status != STAT_INVALID) begin
      int   across;
      logic nb;
      logic na;
      rate_cover(real'($signed(e.cand_x[hit])) / X_SCALE, conv, across, nb, na);
      if (across > 0) n_across++;
      if (nb) n_near_before++;
      if (na) n_near_after++;
    end
    if (stamp.status != STAT_INVALID && !e.future && !e.wild) begin
      if (stamp.sec < sec_hist[conv]) n_borrow++;
      if (stamp.sec > sec_hist[conv]) n_carry++;
      if (ep == last_epoch && total < last_total) fail("stamp decreased within an epoch");
      last_epoch = ep;
      last_total = total;
    end
  endtask

  task automatic check_offsets();
    logic stable;
    logic want_valid;
    stable = rst_n && !pend_valid;
    foreach (clear_q[i]) begin
      if (clear_q[i] > cyc - 4) stable = 1'b0;
    end
    if (!stable) return;
    want_valid = set_present[0] && (set_status[0] != STAT_INVALID);
    if (offsets_valid != want_valid) begin
      fail($sformatf("offsets_valid %0b, expected %0b", offsets_valid, want_valid));
      return;
    end
    if (!set_present[0] && offset != '0) fail("offsets not cleared");
    if (!want_valid) return;
    n_ofs_chk++;
    for (int k = 0; k < PCS_LANES; k++) begin
      longint d;
      d = longint'($signed(offset[k])) - to_units(set_off[0][k]);
      if (d > TOL_UNITS || d < -TOL_UNITS) begin
        fail($sformatf("offset of lane %0d off by %0d units", k, d));
      end
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  task automatic new_epoch(input big_t delta);
    int old;
    old = epoch;
    epoch = (epoch + 1) % 65536;
    tod_off[epoch] = tod_off[old] + delta;
    lat_e[epoch]   = lat_e[old];
    asym_e[epoch]  = asym_e[old];
    n_epochs++;
  endtask

  task automatic note_clear();
    clear_q.push_back(cyc);
    set_present[0] = 1'b0;
    if (pend_valid && pend_first < cyc) pend_valid = 1'b0;
  endtask

  task automatic queue_round(input longint b);
    longint rel;
    if (!aligned_set) return;
    rel = cyc;
    if (b % INTERVAL == 0 || b == extra_round) begin
      real                               earliest;
      int                                dmax;
      logic                              any_perr;
      logic [PCS_LANES-1:0][DEPTH_W-1:0] dep;
      tag_t [PCS_LANES-1:0]              tags;
      real                               marker   [PCS_LANES];
      tags = '0;
      for (int k = 0; k < PCS_LANES; k++) begin
        longint shifted;
        shifted   = b + ((k == bump_lane) ? longint'(bump_blocks) : 0);
        marker[k] = lane_time(k, shifted);
        tags[k]   = lane_tag(k, shifted);
      end
      earliest = marker[0];
      for (int k = 1; k < PCS_LANES; k++) begin
        if (marker[k] < earliest) earliest = marker[k];
      end
      stage_status = STAT_VALID;
      dmax         = 0;
      for (int k = 0; k < PCS_LANES; k++) begin
        stage_dep[k] = lane_depth(k, b);
        dep[k] = DEPTH_W'(stage_dep[k]);
        if (stage_dep[k] > dmax) dmax = stage_dep[k];
        stage_off[k] = marker[k] - earliest;
        stage_status = worse(stage_status, trk_status(perm[k]));
      end
      any_perr = (perr_word >= 0);
      if (any_perr) stage_status = STAT_INVALID;
      for (int k = 0; k < PCS_LANES; k++) begin
        real err;
        err = stage_off[k] - real'(dmax - stage_dep[k]) * BLOCK_NS;
        stage_chk[k] = (err <= CHECK_TOL * BLOCK_NS) && (err >= -CHECK_TOL * BLOCK_NS);
      end
      // legal skew and latency spread must never fail the coarse check
      for (int k = 0; k < PCS_LANES; k++) begin
        if (!stage_chk[k] && k != bump_lane) fail($sformatf("coarse check fails on lane %0d", k));
      end
      round_depth[b] = dep;
      round_tag[b]   = tags;
      for (int w = 0; w < ROUND_WORDS; w++) begin
        item_t it;
        it        = '{default: '0};
        it.due    = rel;
        it.marker = 1'b1;
        it.word   = 3'(w);
        it.round  = b;
        it.perr   = (w == perr_word);
        mrk_q.push_back(it);
      end
      bump_lane = -1;
      perr_word = -1;
      if (double_round) begin
        extra_round  = b + 1;
        double_round = 1'b0;
      end
    end else begin
      for (int k = 0; k < PCS_LANES; k++) begin
        if (real'($urandom % 1000) < start_prob * 1000.0) begin
          item_t it;
          it       = '{default: '0};
          it.due   = rel;
          it.lane  = 5'(k);
          it.round = b;
          it.depth = DEPTH_W'(lane_depth(k, b));
          start_q.push_back(it);
        end
      end
    end
  endtask

  // one codeword in RS-FEC mode: a marker codeword, or starts at random
  // codeword bits in stream order
  task automatic queue_cw(input longint c);
    if (!aligned_set) return;
    if (c % CW_INTERVAL == 0) begin
      real                                earliest;
      int                                 dmax;
      logic [FEC_LANES-1:0][CDEPTH_W-1:0] dep;
      tag_t [FEC_LANES-1:0]               tags;
      real                                marker   [FEC_LANES];
      item_t                              it;
      for (int x = 0; x < FEC_LANES; x++) begin
        marker[x] = fec_time(x, c);
        tags[x]   = fec_tag(x, c);
      end
      earliest = marker[0];
      for (int x = 1; x < FEC_LANES; x++) begin
        if (marker[x] < earliest) earliest = marker[x];
      end
      stage_status = STAT_VALID;
      dmax         = 0;
      for (int k = 0; k < PCS_LANES; k++) begin
        stage_off[k] = 0.0;
        stage_chk[k] = 1'b0;
        stage_dep[k] = 0;
      end
      for (int x = 0; x < FEC_LANES; x++) begin
        stage_dep[x] = fec_depth(x, c);
        dep[x] = CDEPTH_W'(stage_dep[x]);
        if (stage_dep[x] > dmax) dmax = stage_dep[x];
        stage_off[x] = marker[x] - earliest;
        stage_status = worse(stage_status, trk_status(fperm[x]));
      end
      if (perr_lane >= 0) stage_status = STAT_INVALID;
      for (int x = 0; x < FEC_LANES; x++) begin
        real err;
        err = stage_off[x] - real'(dmax - stage_dep[x]) * CHUNK_NS;
        stage_chk[x] = (err <= CHUNK_TOL * CHUNK_NS) && (err >= -CHUNK_TOL * CHUNK_NS);
        if (!stage_chk[x]) fail($sformatf("coarse check fails on FEC lane %0d", x));
      end
      cw_depth[c]  = dep;
      cw_tag[c]    = tags;
      it           = '{default: '0};
      it.due       = cyc;
      it.marker    = 1'b1;
      it.fec       = 1'b1;
      it.round     = c;
      it.perr      = (perr_lane >= 0);
      it.perr_blk  = 2'(perr_lane);
      mrk_q.push_back(it);
      perr_lane    = -1;
      n_fec_sets++;
    end else begin
      int slot_pos[$];
      for (int j = 0; j < 20; j++) begin
        if (real'($urandom % 1000) < start_prob * 1000.0) begin
          slot_pos.push_back(264 * j + int'($urandom % 264));
        end
      end
      if (edge_pos) begin
        slot_pos.push_front(0);
        slot_pos.push_back(CW_BITS - 1);
        edge_pos = 1'b0;
      end
      foreach (slot_pos[i]) begin
        item_t it;
        it       = '{default: '0};
        it.due   = cyc;
        it.fec   = 1'b1;
        it.round = c;
        it.pos   = 13'(slot_pos[i]);
        it.depth = CDEPTH_W'(fec_depth(0, c));
        start_q.push_back(it);
      end
    end
  endtask

  task automatic emit_start(input item_t it);
    exp_t e;
    int   k;
    int   p;
    real  t_start;
    int   ncand;
    logic faulty;
    logic bad_hold;
    int   depth;
    int   tol;
    int   pos;

    k         = int'(it.lane);
    p         = it.fec ? fperm[0] : perm[k];
    depth     = int'(it.depth) + (bad_depth ? (it.fec ? 25 : 6) : 0);
    tol       = it.fec ? CHUNK_TOL : DEPTH_TOL;
    pos       = it.fec ? int'(it.pos) : POS_PCS_BLOCK * k;
    bad_hold  = bad_depth;
    faulty    = bad_fault;
    bad_depth = 1'b0;
    bad_fault = 1'b0;

    start_valid <= 1'b1;
    start.num   <= NUM_W'(num_ctr);
    start.lane  <= PCS_W'(k);
    start.phys  <= LANE_W'(p);
    start.tag   <= it.fec ? fec_tag(0, it.round) : lane_tag(k, it.round);
    start.depth <= CDEPTH_W'(depth);
    start.pos   <= APOS_W'(pos);
    start.fault <= faulty;

    t_start  = it.fec ? fec_time(0, it.round) : lane_time(k, it.round);
    e        = '{default: '0};
    e.cyc    = cyc;
    e.num    = 16'(num_ctr);
    e.future = !it.fec && (it.round >= next_round);
    e.fec    = it.fec;
    e.fec_fault = it.fec && faulty;
    e.edge_pos  = it.fec && (pos == 0 || pos == CW_BITS - 1);
    ncand    = 0;
    for (int s = 0; s < 2; s++) begin
      logic    use_set;
      status_e st;
      use_set = (s == 0) || (pend_valid && pend_complete && cyc > pend_last);
      if (use_set) begin
        int ddiff;
        ddiff = set_present[s] ? depth - set_dep[s][k] : 0;
        if (!bad_hold && (ddiff > tol || ddiff < -tol)) begin
          fail($sformatf("depth check fails on lane %0d by %0d", k, ddiff));
        end
        if (set_present[s] && !set_chk[s][k] && ddiff <= tol && ddiff >= -tol) begin
          e.check_fail = 1'b1;
        end
        if (it.fec && set_present[s] && set_status[s] == STAT_INVALID) e.set_bad = 1'b1;
        if (faulty || !set_present[s] || set_status[s] == STAT_INVALID
            || !set_chk[s][k] || ddiff > tol || ddiff < -tol) begin
          st = STAT_INVALID;
        end else if (set_status[s] == STAT_DEGRADED) begin
          st = STAT_DEGRADED;
        end else begin
          st = STAT_VALID;
        end
        e.cand_status[ncand] = 2'(st);
        if (it.fec) begin
          e.cand_x[ncand] = 64'(longint'(
              (t_start - (set_present[s] ? set_off[s][k] : 0.0) + real'(pos) * BIT_NS) * X_SCALE));
        end else begin
          e.cand_x[ncand] = 64'(longint'(
              (t_start - (set_present[s] ? set_off[s][k] : 0.0) + real'(k) * AGG_NS) * X_SCALE));
        end
        ncand++;
      end
    end
    // the tracker of the next cycle moves the start to a chosen instant
    if (it.wild) begin
      real    x0;
      real    target;
      real    jitter;
      longint conv;
      x0     = real'($signed(e.cand_x[0])) / X_SCALE;
      conv   = cyc + CONV_AT - HIST_LAG;
      jitter = (real'($urandom % 4001) / 1000.0 - 2.0) * PERIOD_NS;
      case (wild_kind)
        1: target = real'(conv) * PERIOD_NS + jitter;
        2: target = real'(conv) * PERIOD_NS - WINDOW_NS + jitter;
        3: begin
          target = x0;
          for (int i = chg_edge.size() - 1; i >= 0; i--) begin
            if (chg_edge[i] <= cyc && ($urandom % 3 != 0 || i == 0)) begin
              target = real'(chg_edge[i]) * PERIOD_NS + jitter;
              break;
            end
          end
        end
        default: target = x0 + 2.0 ** 31 / TB_SCALE;
      endcase
      wild_shift_ns = target - x0;
      for (int i = 0; i < ncand; i++) begin
        e.cand_x[i] = 64'($signed(e.cand_x[i]) + longint'(wild_shift_ns * X_SCALE));
      end
      e.wild = 1'b1;
    end
    e.ncand     = 2'(ncand);
    e.phys      = 2'(p);
    fresh       = e;
    fresh_valid = 1'b1;
    num_ctr++;
    if (pend_valid && pend_complete) starts_since++;
  endtask

  task automatic emit_marker(input item_t it);
    int w;
    w = int'(it.word);
    mrk_valid <= 1'b1;
    mrk.word  <= it.word;
    for (int i = 0; i < WORD_BLOCKS; i++) begin
      int k;
      k = 4 * w + i;
      if (it.fec) begin
        mrk.perr[i]  <= it.perr && (i == int'(it.perr_blk));
        mrk.phys[i]  <= LANE_W'(fperm[i]);
        mrk.depth[i] <= cw_depth[it.round][i];
        mrk.tag[i]   <= cw_tag[it.round][i];
      end else begin
        mrk.perr[i]  <= it.perr && (i == 1);
        mrk.phys[i]  <= LANE_W'(perm[k]);
        mrk.depth[i] <= CDEPTH_W'(round_depth[it.round][k]);
        mrk.tag[i]   <= round_tag[it.round][k];
      end
    end
    if (w == 2 && cyc > 3000 && !mid_fault_done) begin
      req_fault      = 1'b1;
      mid_fault_done = 1'b1;
      $display("fault inside the marker round at cycle %0d", cyc);
    end
    if (w == 0) begin
      pend_valid    = 1'b1;
      pend_complete = 1'b0;
      pend_first    = cyc;
      set_present[1] = 1'b1;
      set_status[1]  = stage_status;
      for (int k = 0; k < PCS_LANES; k++) begin
        set_off[1][k] = stage_off[k];
        set_chk[1][k] = stage_chk[k];
        set_dep[1][k] = stage_dep[k];
      end
    end
    if ((it.fec || w == ROUND_WORDS - 1) && pend_valid) begin
      pend_complete = 1'b1;
      pend_last     = cyc;
      starts_since  = 0;
      rounds_done++;
    end
  endtask

  task automatic reset_models();
    exp_q.delete();
    fresh_valid = 1'b0;
    wild_next   = 1'b0;
    start_q.delete();
    mrk_q.delete();
    set_present[0] = 1'b0;
    pend_valid     = 1'b0;
    num_ctr        = 0;
    req_lat_model  = '0;
    req_asym_model = '0;
    pend_model     = 1'b0;
    zstep_due      = -1;
    zstep_expect.delete();
    // the applied latency restarts at zero, so a fresh epoch keeps the map exact
    new_epoch('0);
    lat_e[epoch]       = 0;
    asym_e[epoch]      = 0;
    epoch_fixed[epoch] = 1'b1;
  endtask

  // Pending values go to an epoch when it first appears on the history set,
  // in or after the cycle in which they were first present.
  task automatic take_pending();
    longint h;
    int     ep;
    h = cyc - HIST_LAG;
    if (h < 1) return;
    ep = epoch_hist[h];
    if (ep == epoch_hist[h-1] || epoch_fixed.exists(ep)) return;
    epoch_fixed[ep] = 1'b1;
    if (pend_model && pend_cycle == cyc) boundary_epoch[ep] = 1'b1;
    if (pend_model) begin
      lat_e[ep]  = longint'(req_lat_model);
      asym_e[ep] = longint'(req_asym_model);
      pend_model = 1'b0;
    end else begin
      lat_e[ep]  = lat_e[epoch_hist[h-1]];
      asym_e[ep] = asym_e[epoch_hist[h-1]];
    end
  endtask

  logic in_reset = 1'b1;
  logic aligned_prev = 1'b0;
  logic fec_prev = 1'b0;
  logic restart_prev = 1'b0;

  always @(posedge clk) begin
    // outputs of the cycle that just ended
    if (stamp_valid) check_stamp();
    if (zstep_req) begin
      n_zstep++;
      if (zstep_expect.size() == 0 || zstep_expect[0] != cyc) begin
        fail("unexpected zstep_req");
      end
      if (zstep_due < 0) zstep_due = cyc + 2;
    end
    while (zstep_expect.size() > 0 && zstep_expect[0] <= cyc) begin
      if (zstep_expect[0] < cyc || !zstep_req) fail("missing zstep_req");
      void'(zstep_expect.pop_front());
    end
    if (active_prev) check_offsets();
    while (clear_q.size() > 0 && clear_q[0] < cyc - 64) void'(clear_q.pop_front());

    cyc = cyc + 1;
    if (cyc >= MAX_CYC) $fatal(1, "watchdog: test did not finish");

    // nominal time, time base and applied rate
    n40   = n40 + 88'(RATE_NOMINAL);
    e40   = e40 + 88'(rate_now);
    t_now = time_of(n40);
    e40_hist[cyc] = e40;
    next_rate();

    start_valid <= 1'b0;
    mrk_valid   <= 1'b0;
    fault       <= 1'b0;
    restart     <= 1'b0;
    trk_reacq   <= '0;

    if (reset_left > 0) begin
      rst_n <= 1'b0;
      reset_left--;
      if (!in_reset) reset_models();
      in_reset    = 1'b1;
      active_prev = 1'b0;
    end else begin
      rst_n <= 1'b1;
      // new values count for an epoch that appears in their first cycle
      if (cfg_latency != req_lat_model || cfg_asym != req_asym_model) begin
        req_lat_model  = cfg_latency;
        req_asym_model = cfg_asym;
        pend_model     = 1'b1;
        pend_cycle     = cyc;
        zstep_expect.push_back(cyc + 1);
      end
      active_prev = 1'b1;
    end

    if (zstep_due >= 0 && zstep_due <= cyc) begin
      new_epoch('0);
      zstep_due = -1;
    end
    if (req_step) begin
      new_epoch(step_amount);
      req_step = 1'b0;
    end

    begin
      big_t total;
      tod_t now;
      total = big_t'(e40[87:24]) + tod_off[epoch];
      now.tb    = e40[87:24];
      now.sec   = SEC_W'(total / NS_WRAP);
      {now.ns, now.frac} = (NS_W + FRAC_W)'(total % NS_WRAP);
      now.epoch = EPOCH_W'(epoch);
      tod <= now;
      epoch_hist[cyc] = epoch;
      sec_hist[cyc]   = longint'(total / NS_WRAP);
      build_hist(cyc, now);
      hist <= hist_rec[(cyc > HIST_LAG) ? cyc - HIST_LAG : 1];
    end
    if (!in_reset) take_pending();

    port_cfg.latency <= cfg_latency;
    port_cfg.asym    <= cfg_asym;

    // trackers
    for (int p = 0; p < LANES; p++) begin
      real    edge_time;
      longint count;
      count     = longint'($floor((t_now - SYNC_NS - phase_p[p]) / (64.0 * ui_p[p])));
      edge_time = phase_p[p] + real'(count) * 64.0 * ui_p[p];
      trk[p].c_last   <= CYCLE_W'(count);
      trk[p].t_last   <= origin_tb + 64'(to_units(edge_time));
      trk[p].ui       <= UI_W'(longint'(ui_p[p] * (2.0 ** 40)));
      trk[p].acquired <= lane_acq[p];
      trk[p].degraded <= lane_deg[p];
    end

    // the tracker state of the cycle after a start record is the one used
    if (fresh_valid) begin
      for (int i = 0; i < int'(fresh.ncand); i++) begin
        if (!lane_acq[fresh.phys]) begin
          fresh.cand_status[i] = 2'(STAT_INVALID);
        end else if (lane_deg[fresh.phys] && fresh.cand_status[i] == 2'(STAT_VALID)) begin
          fresh.cand_status[i] = 2'(STAT_DEGRADED);
        end
      end
      exp_q.push_back(fresh);
      fresh_valid = 1'b0;
    end

    // a tracker estimate moved by a chosen span, seen only by the start
    // record of the previous cycle
    if (wild_next) begin
      for (int p = 0; p < LANES; p++) begin
        real    edge_time;
        longint count;
        count     = longint'($floor((t_now - SYNC_NS - phase_p[p]) / (64.0 * ui_p[p])));
        edge_time = phase_p[p] + real'(count) * 64.0 * ui_p[p];
        trk[p].t_last <= origin_tb + 64'(to_units(edge_time + wild_shift_ns));
      end
      wild_next = 1'b0;
    end

    if (active_prev) begin
      // clear events
      if (in_reset) begin
        in_reset     = 1'b0;
        aligned_prev = 1'b0;
        fec_prev     = 1'b0;
        restart_prev = 1'b0;
      end
      aligned <= aligned_set;
      if (aligned_set != aligned_prev) note_clear();
      aligned_prev = aligned_set;
      // The port restarts with every change of mode, and alone on a change
      // of the marker interval. The unit registers the restart, so it
      // clears as a fault of the next cycle would.
      if (restart_prev) note_clear();
      fec_mode <= fec_set;
      restart  <= (fec_set != fec_prev) || req_restart;
      if (fec_set != fec_prev) begin
        n_mode_clear++;
      end else if (req_restart) begin
        n_restart_clear++;
      end
      restart_prev = (fec_set != fec_prev) || req_restart;
      fec_prev     = fec_set;
      req_restart  = 1'b0;
      // a start record in the cycle of the fault
      if (req_fault) begin
        item_t it;
        fault <= 1'b1;
        req_fault = 1'b0;
        note_clear();
        it       = '{default: '0};
        it.lane  = 5'($urandom % PCS_LANES);
        it.round = next_round - 1;
        it.depth = DEPTH_W'(lane_depth(int'(it.lane), it.round));
        start_q.push_front(it);
      end
      if (req_reacq >= 0) begin
        trk_reacq[req_reacq] <= 1'b1;
        req_reacq = -1;
        note_clear();
      end

      // rounds and codewords reach the calculator after the latest lane plus
      // a fixed delay
      if (fec_set) begin
        while (t_now >= cw_wire(next_cw) + MAX_SKEW + DELIVER_NS) begin
          queue_cw(next_cw);
          next_cw++;
        end
      end else begin
        while (t_now >= round_wire(next_round) + MAX_SKEW + DELIVER_NS) begin
          queue_round(next_round);
          next_round++;
        end
      end

      // a tag newer than the tracker's last count maps with a negative count
      if (future_start) begin
        item_t  it;
        longint b;
        it = '{default: '0};
        // the start must still lie before the edge that converts it
        for (int tries = 0; tries < 40; tries++) begin
          int k;
          k = int'($urandom % PCS_LANES);
          b = next_round;
          while (lane_time(k, b) < t_now - 1.0) b++;
          it.lane = 5'(k);
          if (lane_time(k, b) - (set_present[0] ? set_off[0][k] : 0.0) + real'(k) * AGG_NS
              < t_now + real'(CONV_AT - HIST_LAG - 1) * PERIOD_NS)
            break;
        end
        it.round     = b;
        it.depth     = DEPTH_W'(lane_depth(int'(it.lane), b));
        future_start = 1'b0;
        start_q.push_front(it);
      end
      if (wild_start) begin
        item_t it;
        it         = '{default: '0};
        it.lane    = 5'($urandom % PCS_LANES);
        it.round   = next_round - 1;
        it.depth   = DEPTH_W'(lane_depth(int'(it.lane), it.round));
        it.wild    = 1'b1;
        wild_start = 1'b0;
        wild_next  = 1'b1;
        start_q.push_front(it);
      end
      if (start_q.size() > 0 && start_q[0].due <= cyc) emit_start(start_q.pop_front());
      if (mrk_q.size() > 0 && mrk_q[0].due <= cyc) emit_marker(mrk_q.pop_front());

      if (pend_valid && pend_complete && cyc > pend_last + SET_WIN + starts_since) begin
        set_present[0] = set_present[1];
        set_status[0]  = set_status[1];
        for (int k = 0; k < PCS_LANES; k++) begin
          set_off[0][k] = set_off[1][k];
          set_chk[0][k] = set_chk[1][k];
          set_dep[0][k] = set_dep[1][k];
        end
        pend_valid = 1'b0;
      end
    end else begin
      aligned  <= 1'b0;
      fec_mode <= 1'b0;
    end
  end

  // ==========================================================================
  // Scenario
  // ==========================================================================

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  // tracker status changes land well clear of any round being mapped
  task automatic quiet_point();
    int seen;
    seen = rounds_done;
    while (rounds_done == seen) wait_cycles(1);
    wait_cycles(150);
  endtask

  task automatic step_tod(input big_t amount);
    step_amount = amount;
    req_step    = 1'b1;
    wait_cycles(1);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    // time base 3 us below 2^32 ns, time of day 6 us below a second
    origin_tb = 64'h0001_0000_0000_0000 - 64'(to_units(3000.0));
    n40 = 88'(origin_tb) << 24;
    e40 = n40;
    e40_hist[0]  = e40;
    rate_hist[0] = RATE_NOMINAL;
    t_now = 0.0;
    epoch = 5;
    tod_off[epoch] = big_t'(64'hFFFF_FFFF) * NS_WRAP + big_t'(to_units(1.0e9 - 6000.0)) -
        big_t'(origin_tb);
    lat_e[epoch] = 0;
    asym_e[epoch] = 0;
    req_lat_model = '0;
    req_asym_model = '0;
    pend_model = 1'b0;

    for (int p = 0; p < LANES; p++) begin
      ui_p[p]     = UI_NS * (1.0 + PPM * 1.0e-6);
      phase_p[p]  = -(65100.0 + 37.0 * p + real'($urandom % 1000) / 1000.0) * 64.0 * ui_p[p];
      lane_acq[p] = 1'b1;
      lane_deg[p] = 1'b0;
    end
    place_lanes(0);

    port_cfg     = '0;
    tod          = '0;
    hist         = '0;
    trk          = '0;
    trk_reacq    = '0;
    aligned      = 1'b0;
    fault        = 1'b0;
    fec_mode     = 1'b0;
    restart      = 1'b0;
    start_valid  = 1'b0;
    start        = '0;
    mrk_valid    = 1'b0;
    mrk          = '0;
    cfg_latency  = OFS_W'(to_units(37.5));
    cfg_asym     = OFS_W'(to_units(1.25));

    // reset, then a start in the first cycle after it
    future_start = 1'b1;
    wait_cycles(12);
    start_prob = 0.12;
    wait_cycles(4000);

    // latency and asymmetry under heavy traffic
    start_prob = 0.3;
    wait_cycles(300);
    future_start = 1'b1;
    cfg_latency = OFS_W'(to_units(52.125));
    cfg_asym    = OFS_W'(-to_units(3.5));
    wait_cycles(600);

    // steps between start and conversion
    step_tod(big_t'(to_units(1234.5678)));
    wait_cycles(600);
    step_tod(-big_t'(to_units(777.25)));
    wait_cycles(300);
    start_prob = 0.12;

    // degraded tracker
    quiet_point();
    lane_deg[2] = 1'b1;
    wait_cycles(400);
    quiet_point();
    lane_deg[2] = 1'b0;
    wait_cycles(400);
    future_start = 1'b1;

    // reacquisition and a tracker out of lock
    quiet_point();
    req_reacq   = 1;
    lane_acq[1] = 1'b0;
    wait_cycles(400);
    quiet_point();
    lane_acq[1] = 1'b1;
    wait_cycles(700);

    // port fault, restart with the mode kept, marker parity error
    req_fault = 1'b1;
    wait_cycles(400);
    req_restart = 1'b1;
    wait_cycles(400);
    perr_word = 2;
    wait_cycles(700);

    // coarse checks
    // the latest lane arrives six blocks late, which its depth contradicts
    bump_lane = 0;
    for (int k = 1; k < PCS_LANES; k++) begin
      if (lane_time(k, next_round) > lane_time(bump_lane, next_round)) bump_lane = k;
    end
    bump_blocks = 6;
    wait_cycles(500);
    bad_depth = 1'b1;
    wait_cycles(50);
    bad_fault = 1'b1;
    wait_cycles(50);
    future_start = 1'b1;
    wait_cycles(100);
    wild_start = 1'b1;
    wait_cycles(100);
    double_round = 1'b1;
    wait_cycles(400);

    // negative latency puts stamps past the next second
    cfg_latency = OFS_W'(-to_units(20000.0));
    wait_cycles(100);
    begin
      big_t total;
      big_t nsfrac;
      total  = big_t'(e40[87:24]) + tod_off[epoch];
      nsfrac = total % NS_WRAP;
      step_tod(NS_WRAP - big_t'(to_units(10000.0)) - nsfrac);
    end
    wait_cycles(600);
    cfg_latency = OFS_W'(to_units(10.0));
    wait_cycles(300);

    // latency and asymmetry both at the top of their range, just after a
    // second, then both at the bottom, just before one
    n_edge_borrow = n_borrow;
    cfg_latency = 32'sh7FFF_FFFF;
    cfg_asym = 32'sh7FFF_FFFF;
    wait_cycles(100);
    begin
      big_t total;
      big_t nsfrac;
      total  = big_t'(e40[87:24]) + tod_off[epoch];
      nsfrac = total % NS_WRAP;
      step_tod(NS_WRAP + big_t'(to_units(20000.0)) - nsfrac);
    end
    wait_cycles(600);
    if (n_borrow == n_edge_borrow) fail("no stamp borrowed with the largest latency");
    n_edge_carry = n_carry;
    cfg_latency = 32'sh8000_0000;
    cfg_asym = 32'sh8000_0000;
    wait_cycles(100);
    begin
      big_t total;
      big_t nsfrac;
      total  = big_t'(e40[87:24]) + tod_off[epoch];
      nsfrac = total % NS_WRAP;
      step_tod(NS_WRAP - big_t'(to_units(30000.0)) - nsfrac);
    end
    wait_cycles(600);
    if (n_carry == n_edge_carry) fail("no stamp carried with the most negative latency");
    cfg_latency = OFS_W'(to_units(10.0));
    cfg_asym = '0;
    wait_cycles(300);

    // latency writes a few cycles after a step, so that the epoch of the
    // step reaches the history set just before, with or just after them
    start_prob = 0.3;
    for (int lag = 0; lag < 6; lag++) begin
      repeat (2) begin
        step_amount = big_t'(to_units(3.0));
        req_step    = 1'b1;
        wait_cycles(lag);
        cfg_latency = cfg_latency + OFS_W'(to_units(1.5));
        wait_cycles(40);
      end
    end
    start_prob = 0.12;
    wait_cycles(200);

    // retrain with another lane assignment
    aligned_set = 1'b0;
    wait_cycles(50);
    place_lanes(next_round + 1);
    aligned_set = 1'b1;
    wait_cycles(1000);

    // rate changes at random edges, and starts moved next to a change, the
    // converting edge or the start of the window
    rate_mode = 1;
    rate_next = cyc + 1;
    repeat (60) begin
      wait_cycles(60);
      wild_kind  = 1 + int'($urandom % 3);
      wild_start = 1'b1;
    end

    // bursts of five to eight changes, far inside the window
    rate_mode  = 2;
    burst_left = 0;
    rate_next  = cyc + 1;
    repeat (60) begin
      wait_cycles(60);
      wild_kind  = 1 + int'($urandom % 3);
      wild_start = 1'b1;
    end
    rate_mode = 0;
    wild_kind = 0;

    // core reset in mid-traffic, then a start in the first cycle after it
    reset_left   = 6;
    future_start = 1'b1;
    wait_cycles(1200);

    // core reset that ends as a marker round arrives
    begin
      int     reset_cycles;
      longint round;
      real    due;
      int     valid_before;
      item_t  it;

      // The model holds rounds during the reset, so a round that falls due
      // two cycles before the release reaches the unit in the first cycle
      // after it.
      reset_cycles = 8;
      round = (next_round + INTERVAL - 1) / INTERVAL * INTERVAL;
      due = round_wire(round) + MAX_SKEW + DELIVER_NS;
      while (due <= t_now + real'(reset_cycles) * PERIOD_NS) begin
        round += INTERVAL;
        due = round_wire(round) + MAX_SKEW + DELIVER_NS;
      end
      while (due > t_now + real'(reset_cycles - 2) * PERIOD_NS) wait_cycles(1);
      reset_left = reset_cycles;
      wait_cycles(reset_cycles + 1);

      // first word in the first cycle after the release
      if (!pend_valid || pend_first != cyc) begin
        fail("marker round does not start in the first cycle after the reset");
      end

      // start behind the last word
      while (!pend_complete) wait_cycles(1);
      it       = '{default: '0};
      it.lane  = 5'($urandom % PCS_LANES);
      it.round = next_round - 1;
      it.depth = DEPTH_W'(lane_depth(int'(it.lane), it.round));
      start_q.push_front(it);

      // set in force until the next round
      while (!set_present[0]) wait_cycles(1);
      if (!offsets_valid) fail("no offset set from the round at the release");
      valid_before = n_valid;
      wait_cycles(200);
      if (n_valid - valid_before < 20) fail("too few valid stamps after the round at the release");
    end

    // RS-FEC mode, entered with the queues empty as after a port restart
    start_prob = 0.0;
    while (start_q.size() > 0 || mrk_q.size() > 0) wait_cycles(1);
    wait_cycles(30);
    place_fec(0);
    next_cw    = 0;
    fec_set    = 1'b1;
    start_prob = 0.3;
    wait_cycles(1500);
    edge_pos = 1'b1;
    wait_cycles(300);
    bad_fault = 1'b1;
    wait_cycles(100);
    bad_depth = 1'b1;
    wait_cycles(300);

    // a marker chunk parity error, then clean sets again
    perr_lane = int'($urandom % FEC_LANES);
    wait_cycles(1200);

    // restart with the mode kept
    req_restart = 1'b1;
    wait_cycles(500);

    // degraded tracker on another FEC lane
    quiet_point();
    lane_deg[fperm[2]] = 1'b1;
    wait_cycles(400);
    quiet_point();
    lane_deg[fperm[2]] = 1'b0;
    wait_cycles(300);
    step_tod(big_t'(to_units(321.125)));
    edge_pos = 1'b1;
    wait_cycles(600);

    // back to PCS mode
    start_prob = 0.0;
    while (start_q.size() > 0 || mrk_q.size() > 0) wait_cycles(1);
    wait_cycles(30);
    place_lanes(next_round + 1);
    fec_set    = 1'b0;
    start_prob = 0.12;
    wait_cycles(1500);

    start_prob = 0.0;
    wait_cycles(200);

    if (exp_q.size() != 0) fail($sformatf("%0d starts without a stamp", exp_q.size()));
    if (n_valid < 500) fail("too few valid stamps");
    if (n_degraded < 20) fail("too few degraded stamps");
    if (n_borrow < 1) fail("no stamp borrowed a second");
    if (n_carry < 1) fail("no stamp carried into the next second");
    if (n_ofs_chk < 1000) fail("offset registers were rarely checked");
    if (n_future < 2) fail("too few stamps with a negative count were checked");
    if (n_check_invalid < 1) fail("no stamp was invalid by the offset check alone");
    if (n_across < 300) fail("too few stamps across a change of rate");
    if (n_near_before < 3) fail("too few starts just before a change");
    if (n_near_after < 3) fail("too few starts just after a change");
    if (n_horizon < 3) fail("too few starts behind the horizon");
    if (n_outside < 3) fail("too few starts outside the window");
    if (n_ahead < 3) fail("too few starts after the converting edge");
    if (n_boundary < 1) fail("no stamp in an epoch that met new latency values");
    if (n_fec_valid < 300) fail("too few valid stamps in RS-FEC mode");
    if (n_fec_fault < 1) fail("no RS-FEC start fault gave an invalid stamp");
    if (n_fec_set_bad < 5) fail("too few stamps against an RS-FEC set with a parity error");
    if (n_fec_edge < 4) fail("too few valid stamps at the first and last codeword bit");
    if (n_fec_sets < 5) fail("too few RS-FEC marker codewords");
    if (n_mode_clear != 2) fail("mode changes were not both made");
    if (n_restart_clear != 2) fail("restarts with the mode kept were not both made");

    $display("stamps %0d: valid %0d, degraded %0d, invalid %0d", n_stamps, n_valid, n_degraded,
             n_invalid);
    $display("borrow %0d, carry %0d, epochs %0d, zstep %0d, largest error %0d units", n_borrow,
             n_carry, n_epochs, n_zstep, max_err);
    $display("negative counts %0d, offset check failures %0d, offset register checks %0d",
             n_future, n_check_invalid, n_ofs_chk);
    $display("changes %0d, across %0d, just before %0d, just after %0d, moved starts %0d",
             chg_edge.size(), n_across, n_near_before, n_near_after, n_wild);
    $display("invalid behind the horizon %0d, outside the window %0d, ahead %0d", n_horizon,
             n_outside, n_ahead);
    $display("epochs that met new latency values %0d, their stamps %0d", boundary_epoch.size(),
             n_boundary);
    $display("RS-FEC stamps: valid %0d, invalid %0d, faults %0d, against a parity set %0d",
             n_fec_valid, n_fec_invalid, n_fec_fault, n_fec_set_bad);
    $display("RS-FEC marker codewords %0d, end positions %0d, largest error %0d units",
             n_fec_sets, n_fec_edge, max_err_fec);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
