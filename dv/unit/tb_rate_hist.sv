// ============================================================================
// tb_rate_hist.sv : rate history unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb;
  import mtsu_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam int MAX_CYCLES = 1 << 17;
  localparam int RATE_LEAD = 27;
  localparam int NOM_START = 27;
  localparam int DROP_W = RATE_FRAC_W - TB_FRAC_W;
  localparam int HELD = RATE_SEGS + 1;
  localparam logic [63:0] WINDOW = 64'd1 << (AGE_WIN_W + 16);

  // last edge after a change that is still inside the window, from 2^13 ns
  // over the nominal period of 1.739 ns
  localparam int AGE_LAST = 4710;

  // ==========================================================================
  // Unit
  // ==========================================================================

  logic                    clk;
  logic                    rst_n;
  tod_t                    tod;
  logic       [RATE_W-1:0] rate;
  logic       [  TB_W-1:0] nom;
  logic       [RATE_W-1:0] rate_tb;
  rate_hist_t              hist;

  mtsu_rate_hist u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .tod    (tod),
      .rate   (rate),
      .nom    (nom),
      .rate_tb(rate_tb),
      .hist   (hist)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ==========================================================================
  // Model state
  // ==========================================================================

  // Every array is indexed by the cycle since the release of the reset.
  logic [RATE_W-1:0] rate_in_a    [MAX_CYCLES];
  logic [RATE_W-1:0] rate_tb_a    [MAX_CYCLES];
  logic [  TB_W-1:0] nom_a        [MAX_CYCLES];
  tod_t              tod_a        [MAX_CYCLES];
  int                change_a     [      HELD];
  int                changes;
  logic [     127:0] e_model;
  int                cyc;
  int                n_fail;
  int                n_checks;
  int                n_seg_checks;
  int                max_valid;
  int                horizon_seen;
  int                aged_out;
  int                n_rho_up;

  function automatic logic [RATE_W-1:0] rate_at(input int c);
    return (c < 0) ? RATE_NOMINAL : rate_in_a[c];
  endfunction

  function automatic logic [RATE_W-1:0] rate_tb_at(input int c);
    return (c < 0) ? RATE_NOMINAL : rate_tb_a[c];
  endfunction

  // R over the nominal rate with RHO_FRAC_W fraction bits, truncated
  function automatic logic [127:0] rho_exact(input logic [RATE_W-1:0] r);
    return (128'(r) << RHO_FRAC_W) / 128'(RATE_NOMINAL);
  endfunction

  function automatic logic [TB_W-1:0] nom_expected(input int c);
    logic [127:0] k;
    k = (c > NOM_START) ? 128'(c - NOM_START) : '0;
    return TB_W'((k * 128'(RATE_NOMINAL)) >> DROP_W);
  endfunction

  task automatic fail(input string msg);
    n_fail++;
    if (n_fail <= 20) begin
      $display("ERROR %s (cycle %0d)", msg, cyc);
    end
  endtask

  task automatic check_rho(input string what, input logic [RHO_W-1:0] got,
                           input logic [RATE_W-1:0] r);
    logic [127:0] want;
    want = rho_exact(r);
    if (128'(got) == want + 1) begin
      n_rho_up++;
    end
    if (!(128'(got) == want || 128'(got) == want + 1)) begin
      fail($sformatf("%s rho %0d, floor %0d for rate %0d", what, got, want, r));
    end
  endtask

  // ==========================================================================
  // Checks of one cycle
  // ==========================================================================

  task automatic check_cycle();
    int n;
    int b;
    logic [63:0] age;

    n_checks++;
    if ($isunknown({nom, rate_tb, hist})) begin
      fail("unknown output bits");
      return;
    end

    if (nom !== nom_a[cyc]) begin
      fail($sformatf("nom %0h, expected %0h", nom, nom_a[cyc]));
    end
    if (rate_tb !== rate_tb_a[cyc]) begin
      fail($sformatf("rate_tb %0h, expected %0h", rate_tb, rate_tb_a[cyc]));
    end
    if (cyc < 1) begin
      return;
    end

    // the set of edge n, shown by tod in the cycle before
    n = cyc - 1;
    if (hist.tod !== tod_a[n]) begin
      fail("set time of day is not that of its edge");
    end
    if (hist.rate !== rate_tb_a[n]) begin
      fail($sformatf("set rate %0h, expected %0h", hist.rate, rate_tb_a[n]));
    end
    if (hist.nom !== nom_a[n][OFS_W-1:0]) begin
      fail($sformatf("set nom %0h, expected %0h", hist.nom, nom_a[n][OFS_W-1:0]));
    end
    check_rho("set", hist.rho, rate_tb_at(n - 1));

    for (int i = 0; i < RATE_SEGS; i++) begin
      logic want_valid;
      want_valid = 1'b0;
      if (i < changes) begin
        b = change_a[i];
        age = 64'(nom_a[n]) - 64'(nom_a[b]);
        want_valid = age < WINDOW;
      end
      if (hist.seg[i].valid !== want_valid) begin
        fail($sformatf("seg %0d valid %0b, expected %0b", i, hist.seg[i].valid, want_valid));
      end else if (want_valid) begin
        n_seg_checks++;
        if (i + 1 > max_valid) begin
          max_valid = i + 1;
        end
        if (hist.seg[i].nom !== nom_a[b][OFS_W-1:0]) begin
          fail($sformatf("seg %0d nom %0h, expected %0h", i, hist.seg[i].nom, nom_a[b][OFS_W-1:0]));
        end
        if (hist.seg[i].tb !== tod_a[b].tb[OFS_W-1:0]) begin
          fail($sformatf("seg %0d tb %0h, expected %0h", i, hist.seg[i].tb, tod_a[b].tb[OFS_W-1:0]
               ));
        end
        check_rho($sformatf("seg %0d", i), hist.seg[i].rho, rate_tb_at(b - 1));
      end else if (i < changes) begin
        aged_out++;
      end
    end

    begin
      logic want_valid;
      want_valid = 1'b0;
      if (changes > RATE_SEGS) begin
        b = change_a[RATE_SEGS];
        age = 64'(nom_a[n]) - 64'(nom_a[b]);
        want_valid = age < WINDOW;
      end
      if (hist.horizon_valid !== want_valid) begin
        fail($sformatf("horizon valid %0b, expected %0b", hist.horizon_valid, want_valid));
      end else if (want_valid) begin
        horizon_seen++;
        if (hist.horizon !== nom_a[b][OFS_W-1:0]) begin
          fail($sformatf("horizon %0h, expected %0h", hist.horizon, nom_a[b][OFS_W-1:0]));
        end
      end
    end
  endtask

  // ==========================================================================
  // Stimulus of one cycle
  // ==========================================================================

  // The time base starts after the 28th edge and advances with the rate of
  // 28 cycles earlier, as the time-of-day counter publishes it.
  task automatic model_cycle();
    rate_tb_a[cyc] = rate_at(cyc - RATE_LEAD);
    nom_a[cyc]     = nom_expected(cyc);
  endtask

  task automatic drive_cycle(input logic [RATE_W-1:0] next_rate);
    tod_t t;
    rate_in_a[cyc] = next_rate;
    if (cyc > NOM_START) begin
      e_model = e_model + 128'(rate_tb_a[cyc-1]);
    end
    t.tb    = e_model[DROP_W+:TB_W];
    t.sec   = SEC_W'({$urandom, $urandom});
    t.ns    = NS_W'($urandom);
    t.frac  = FRAC_W'($urandom);
    t.epoch = EPOCH_W'($urandom);
    tod_a[cyc] = t;

    // changes of the rate visible at the time base, newest first
    if (rate_tb_a[cyc] != rate_tb_at(cyc - 1)) begin
      for (int i = HELD - 1; i > 0; i--) begin
        change_a[i] = change_a[i-1];
      end
      change_a[0] = cyc;
      if (changes < HELD) begin
        changes++;
      end
    end

    rate = next_rate;
    tod  = t;
  endtask

  task automatic start_run();
    cyc     = 0;
    changes = 0;
    e_model = '0;
  endtask

  // one cycle from its negative edge: check the outputs, then drive the
  // inputs that the next rising edge samples
  task automatic step(input logic [RATE_W-1:0] next_rate);
    model_cycle();
    check_cycle();
    drive_cycle(next_rate);
    @(negedge clk);
    cyc++;
    if (cyc >= MAX_CYCLES) begin
      $fatal(1, "run longer than the model arrays");
    end
  endtask

  function automatic logic [RATE_W-1:0] random_rate(input int kind);
    logic [RATE_W-1:0] r;
    case (kind)
      0: r = RATE_NOMINAL + RATE_W'($urandom_range(4096)) - RATE_W'(2048);
      1: r = RATE_NOMINAL + RATE_W'($urandom) - RATE_W'(32'h8000_0000);
      2: r = RATE_W'({$urandom, $urandom});
      3: r = '1;
      4: r = RATE_W'(1);
      default: r = RATE_NOMINAL - RATE_W'($urandom_range(1 << 20));
    endcase
    return r;
  endfunction

  logic [RATE_W-1:0] cur_rate;

  task automatic hold(input int cycles);
    repeat (cycles) step(cur_rate);
  endtask

  task automatic change(input int kind);
    logic [RATE_W-1:0] r;
    r = random_rate(kind);
    if (r == cur_rate) begin
      r = ~cur_rate;
    end
    cur_rate = r;
    step(cur_rate);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  // from a negative edge, as every step ends
  task automatic reset_unit(input int cycles);
    rst_n = 1'b0;
    rate  = RATE_NOMINAL;
    tod   = '0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    start_run();
    cur_rate = RATE_NOMINAL;
  endtask

  // bursts of changes, some on consecutive edges, then a gap
  task automatic random_phase(input int rounds);
    for (int k = 0; k < rounds; k++) begin
      int burst;
      burst = int'($urandom_range(9, 1));
      for (int j = 0; j < burst; j++) begin
        change(int'($urandom_range(5)));
        if ($urandom_range(2) != 0) begin
          hold(int'($urandom_range(60)));
        end
      end
      hold(int'($urandom_range(1500, 1)));
    end
  endtask

  initial begin
    int seed;
    n_fail       = 0;
    n_checks     = 0;
    n_seg_checks = 0;
    max_valid    = 0;
    horizon_seen = 0;
    aged_out     = 0;
    n_rho_up     = 0;
    rst_n        = 1'b0;
    rate         = RATE_NOMINAL;
    tod          = '0;
    cur_rate     = RATE_NOMINAL;
    if ($value$plusargs("seed=%d", seed)) begin
      void'($urandom(seed));
    end

    reset_unit(4);

    // a change in the first cycle after the release
    change(0);
    hold(200);

    // changes on consecutive edges, six of them within the window
    for (int j = 0; j < 8; j++) begin
      change(j % 6);
    end
    hold(300);

    // every change ages out over a long quiet period
    hold(4800);

    // five changes spread over the window, so the oldest leaves it first
    for (int j = 0; j < 6; j++) begin
      change(1);
      hold(700);
    end
    hold(4800);

    // a change on the edge on which the oldest held one leaves the window,
    // one edge before and one edge after it
    for (int k = 0; k < 3; k++) begin
      for (int j = 0; j < 4; j++) begin
        change(0);
      end
      hold(AGE_LAST - 4 + k);
      change(0);
      hold(4800);
    end

    random_phase(12);

    // reset with changes in the table and in the rate pipeline
    change(2);
    hold(10);
    change(3);
    hold(3);
    reset_unit(3);
    hold(100);

    random_phase(12);
    hold(4800);

    // checks must have seen full tables and the window close
    if (max_valid < RATE_SEGS) begin
      fail($sformatf("at most %0d valid changes seen", max_valid));
    end
    if (horizon_seen == 0) begin
      fail("no valid horizon seen");
    end
    if (aged_out == 0) begin
      fail("no change seen to leave the window");
    end

    $display("%0d cycles checked, %0d change entries, %0d with a valid horizon", n_checks,
             n_seg_checks, horizon_seen);
    $display("%0d rho values one unit above the floor", n_rho_up);
    if (n_fail != 0) begin
      $display("TEST FAILED: %0d checks failed", n_fail);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
