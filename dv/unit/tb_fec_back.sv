// ============================================================================
// tb_fec_back.sv : smoke testbench of the RS-FEC decoder
// ============================================================================

`timescale 1ns / 1ps

module tb_fec_back;
  import mtsu_pkg::*;

  localparam realtime CLK_PERIOD = 1.739ns;
  localparam int WATCHDOG = 400_000;
  localparam int MAX_ERRORS = 20;
  localparam int LANE_BITS = RS_N / FEC_LANES * SYM_W;
  localparam int DRAIN_CYCLES = 400;
  localparam int RING_BIT_MAX = ROW_BITS;
  localparam int STALL_SPAN = 60;
  localparam int STALL_PERIOD = 200;

  typedef logic [SYM_W-1:0] sym_t;
  typedef sym_t cw_t[RS_N];

  typedef struct {
    logic [XC_W-1:0]     xc;
    int                  idx;
    bit                  am;
    bit                  err;
    bit                  bad;
    bit                  skip_data;
    tag_t                tag;
    logic [LANE_W-1:0]   phys;
    logic [CDEPTH_W-1:0] depth;
  } exp_word_t;

  typedef struct {
    bit corrected;
    bit uncorrectable;
    int sym[FEC_LANES];
  } exp_evt_t;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic      clk;
  logic      rst_n;
  logic      clear;
  fec_cfg_t  fec_cfg;
  logic      row_valid;
  fec_row_t  row;
  logic      out_valid;
  logic      out_ready;
  fec_word_t out;
  logic      mrk_valid;
  fec_mrk_t  mrk;
  fec_evt_t  evt;
  logic      restart;
  logic      perr;

  mtsu_fec_dec dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .fec_cfg  (fec_cfg),
      .row_valid(row_valid),
      .row      (row),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out      (out),
      .mrk_valid(mrk_valid),
      .mrk      (mrk),
      .evt      (evt),
      .restart  (restart),
      .perr     (perr)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = !clk;
  end

  // ==========================================================================
  // Field and encoder
  // ==========================================================================

  // written apart from the package, as an independent reference
  function automatic sym_t mul(input sym_t a, input sym_t b);
    logic [19:0] p;
    p = '0;
    for (int i = 0; i < SYM_W; i++) begin
      if (b[i]) p ^= 20'(a) << i;
    end
    for (int i = 19; i >= SYM_W; i--) begin
      if (p[i]) p ^= 20'h409 << (i - SYM_W);
    end
    return p[SYM_W-1:0];
  endfunction

  function automatic sym_t alpha_pow(input int e);
    sym_t x;
    x = 10'd1;
    for (int i = 0; i < e; i++) x = mul(x, 10'd2);
    return x;
  endfunction

  sym_t gen[RS_PARITY+1];

  // g(x) = (x - alpha^0) ... (x - alpha^13), gen[k] the coefficient of x^k
  task automatic build_generator();
    for (int k = 0; k <= RS_PARITY; k++) gen[k] = '0;
    gen[0] = 10'd1;
    for (int j = 0; j < RS_PARITY; j++) begin
      sym_t root;
      root = alpha_pow(j);
      for (int k = j + 1; k >= 1; k--) begin
        gen[k] = gen[k-1] ^ mul(gen[k], root);
      end
      gen[0] = mul(gen[0], root);
    end
  endtask

  // systematic encoder, symbols 514 to 527 receive the remainder
  task automatic encode(inout cw_t cw);
    sym_t rem[RS_PARITY];
    for (int k = 0; k < RS_PARITY; k++) rem[k] = '0;
    for (int i = 0; i < RS_K; i++) begin
      sym_t fb;
      fb = cw[i] ^ rem[RS_PARITY-1];
      for (int k = RS_PARITY - 1; k >= 1; k--) begin
        rem[k] = rem[k-1] ^ mul(fb, gen[k]);
      end
      rem[0] = mul(fb, gen[0]);
    end
    for (int t = 0; t < RS_PARITY; t++) begin
      cw[RS_K+t] = rem[RS_PARITY-1-t];
    end
  endtask

  function automatic bit syndromes_zero(input cw_t cw);
    for (int j = 0; j < RS_PARITY; j++) begin
      sym_t acc;
      sym_t a;
      acc = '0;
      a   = alpha_pow(j);
      for (int i = 0; i < RS_N; i++) acc = mul(acc, a) ^ cw[i];
      if (acc != '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic cw_bit(input cw_t cw, input int b);
    return cw[b/SYM_W][b%SYM_W];
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================

  int        errors;
  int        words_seen;
  int        evts_seen;
  int        restarts_seen;
  int        perrs_seen;
  int        perr_expected;
  int        restart_expected;
  int        run_model;
  exp_word_t exp_words        [$];
  exp_evt_t  exp_evts         [$];
  fec_mrk_t  exp_mrks         [$];

  task automatic fail(input string msg);
    errors++;
    $display("ERROR: %0t %s", $time, msg);
    if (errors >= MAX_ERRORS) begin
      $display("ERROR: too many errors");
      $finish;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (out_valid && out_ready) begin
        words_seen++;
        if (exp_words.size() == 0) begin
          fail($sformatf("unexpected block idx %0d", out.idx));
        end else begin
          exp_word_t e;
          e = exp_words.pop_front();
          if (int'(out.idx) != e.idx || out.am !== e.am || out.err !== e.err || out.bad !== e.bad
              || out.tag !== e.tag || out.phys !== e.phys || out.depth !== e.depth) begin
            fail($sformatf(
                 "block %0d fields idx %0d am %b err %b bad %b tag %h, expected %0d %b %b %b %h",
                 words_seen,
                 out.idx,
                 out.am,
                 out.err,
                 out.bad,
                 out.tag,
                 e.idx,
                 e.am,
                 e.err,
                 e.bad,
                 e.tag
                 ));
          end
          if (!e.skip_data && out.xc !== e.xc) begin
            fail($sformatf(
                 "block %0d slot %0d data differs in %0d bits",
                 words_seen,
                 e.idx,
                 $countones(
                     out.xc ^ e.xc
                 )
                 ));
          end
        end
      end

      if (mrk_valid !== (out_valid && out.am)) fail("marker chunks not offered with slot 5");
      if (mrk_valid && out_ready) begin
        if (exp_mrks.size() == 0) begin
          fail("unexpected marker chunks");
        end else begin
          fec_mrk_t m;
          m = exp_mrks.pop_front();
          if (mrk !== m) fail("marker chunks differ");
        end
      end

      if (evt.done) begin
        evts_seen++;
        if (exp_evts.size() == 0) begin
          fail("unexpected codeword result");
        end else begin
          exp_evt_t v;
          v = exp_evts.pop_front();
          if (evt.corrected !== v.corrected || evt.uncorrectable !== v.uncorrectable) begin
            fail($sformatf(
                 "result %0d corrected %b uncorrectable %b, expected %b %b",
                 evts_seen,
                 evt.corrected,
                 evt.uncorrectable,
                 v.corrected,
                 v.uncorrectable
                 ));
          end
          for (int x = 0; x < FEC_LANES; x++) begin
            if (int'(evt.sym[x]) != v.sym[x]) begin
              fail($sformatf(
                   "result %0d lane %0d symbols %0d, expected %0d",
                   evts_seen,
                   x,
                   evt.sym[x],
                   v.sym[x]
                   ));
            end
          end
          if (v.uncorrectable) begin
            run_model++;
          end else begin
            run_model = 0;
          end
          if (run_model == 3) begin
            run_model = 0;
            if (!fec_cfg.bypass_ind) restart_expected++;
            if (restart !== !fec_cfg.bypass_ind) fail("restart missing or extra");
          end else if (restart) begin
            fail("restart out of a run of three");
          end
        end
      end else if (restart) begin
        fail("restart without a result");
      end

      if (restart) restarts_seen++;
      if (perr) perrs_seen++;
      if (clear) begin
        exp_words.delete();
        exp_evts.delete();
        exp_mrks.delete();
        run_model = 0;
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  int stall_phase;
  bit stall_spans;
  int cw_count;
  int ready_low_pct;
  int gap_pct;

  // sends one codeword with the given error positions, and pushes its
  // expected blocks, result and marker chunks
  task automatic send_codeword(input int nerr, input bit am, input bit tag_perr,
                               input int flip_row);
    cw_t      good;
    cw_t      rx;
    int       pos       [        $];
    int       lane_count[FEC_LANES];
    bit       unc;
    bit       corrected;
    bit       clean;
    fec_row_t rows      [  CW_ROWS];
    fec_mrk_t m;
    exp_evt_t v;

    for (int i = 0; i < RS_K; i++) good[i] = sym_t'($urandom);
    encode(good);
    if (!syndromes_zero(good)) fail("encoder gives a nonzero syndrome");
    rx = good;
    for (int x = 0; x < FEC_LANES; x++) lane_count[x] = 0;
    while (pos.size() < nerr) begin
      int p;
      bit dup;
      p   = $urandom_range(RS_N - 1);
      dup = 1'b0;
      foreach (pos[k]) if (pos[k] == p) dup = 1'b1;
      if (!dup) begin
        sym_t e;
        e = sym_t'($urandom_range(1023, 1));
        rx[p] ^= e;
        pos.push_back(p);
        lane_count[p%FEC_LANES]++;
      end
    end

    clean = (nerr == 0);
    unc = !clean && (nerr > RS_T || fec_cfg.bypass_corr);
    corrected = !clean && !unc;

    // rows with their chunk tags
    for (int r = 0; r < CW_ROWS; r++) begin
      rows[r].am  = am;
      rows[r].row = ROW_W'(r);
      for (int x = 0; x < FEC_LANES; x++) begin
        for (int k = 0; k < BLOCK_W; k++) begin
          int q;
          q = BLOCK_W * r + k;
          rows[r].chunk[x].blk[k] = rx[FEC_LANES*(q/SYM_W)+x][q%SYM_W];
        end
        rows[r].chunk[x].tag   = tag_t'($urandom);
        rows[r].chunk[x].phys  = LANE_W'(x ^ 1);
        rows[r].chunk[x].depth = CDEPTH_W'($urandom);
        rows[r].chunk[x].perr  = (r == 0 && x == 0) ? tag_perr : 1'b0;
      end
    end
    for (int x = 0; x < FEC_LANES; x++) begin
      m.tag[x]   = rows[0].chunk[x].tag;
      m.phys[x]  = rows[0].chunk[x].phys;
      m.depth[x] = rows[0].chunk[x].depth;
      m.perr[x]  = rows[0].chunk[x].perr;
    end

    // expectations
    v.corrected     = corrected;
    v.uncorrectable = unc;
    for (int x = 0; x < FEC_LANES; x++) v.sym[x] = corrected ? lane_count[x] : 0;
    exp_evts.push_back(v);
    if (am) exp_mrks.push_back(m);
    for (int j = (am ? AM_XC : 0); j < CW_XC; j++) begin
      exp_word_t e;
      for (int b = 0; b < XC_W; b++) begin
        e.xc[b] = cw_bit(unc ? rx : good, XC_W * j + b);
      end
      e.idx       = j;
      e.am        = am && j == AM_XC;
      e.err       = (unc && !fec_cfg.bypass_ind) || flip_row >= 0;
      e.bad       = unc || tag_perr || flip_row >= 0;
      e.skip_data = flip_row >= 0;
      e.tag       = rows[0].chunk[0].tag;
      e.phys      = rows[0].chunk[0].phys;
      e.depth     = rows[0].chunk[0].depth;
      exp_words.push_back(e);
    end
    if (flip_row >= 0) perr_expected++;

    // rows, with gaps at random
    for (int r = 0; r < CW_ROWS; r++) begin
      while ($urandom_range(
          99
      ) < gap_pct) begin
        row_valid <= 1'b0;
        @(posedge clk);
      end
      row_valid <= 1'b1;
      row       <= rows[r];
      @(posedge clk);
      if (r == flip_row) begin
        // The row sits in the input register for a cycle and is written at
        // its end. Its address is taken before and the flip made after.
        int unsigned addr;
        row_valid <= 1'b0;
        @(negedge clk);
        addr = dut.u_buffer.waddr;
        @(negedge clk);
        dut.u_buffer.u_ring.flip_bit(7'(addr), 9'($urandom_range(RING_BIT_MAX - 1)));
      end
    end
    cw_count++;
  endtask

  // out_ready low at random, or for the first STALL_SPAN cycles of every
  // STALL_PERIOD while stall_spans is set
  always @(posedge clk) begin
    stall_phase <= (stall_phase + 1) % STALL_PERIOD;
    if (stall_spans) begin
      out_ready <= stall_phase >= STALL_SPAN;
    end else begin
      out_ready <= ($urandom_range(99) >= ready_low_pct);
    end
  end

  task automatic drain();
    int waited;
    waited = 0;
    row_valid <= 1'b0;
    while ((exp_words.size() != 0 || exp_evts.size() != 0) && waited < 4 * DRAIN_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
    if (exp_words.size() != 0) fail($sformatf("%0d blocks missing", exp_words.size()));
    if (exp_evts.size() != 0) fail($sformatf("%0d results missing", exp_evts.size()));
  endtask

  task automatic pulse_clear();
    row_valid <= 1'b0;
    clear     <= 1'b1;
    @(posedge clk);
    clear <= 1'b0;
    @(posedge clk);
  endtask

  // rows first_row to first_row + count - 1 of a codeword that never
  // completes
  task automatic send_partial(input int first_row, input int count);
    for (int r = first_row; r < first_row + count; r++) begin
      fec_row_t rw;
      rw     = '0;
      rw.row = ROW_W'(r);
      for (int x = 0; x < FEC_LANES; x++)
      rw.chunk[x].blk = BLOCK_W'({$urandom, $urandom, $urandom});
      row_valid <= 1'b1;
      row       <= rw;
      @(posedge clk);
    end
  endtask

  `include "tb_fec_dec_common.svh"

  initial begin
    read_seed();
    build_generator();
    errors           = 0;
    words_seen       = 0;
    evts_seen        = 0;
    restarts_seen    = 0;
    perrs_seen       = 0;
    perr_expected    = 0;
    restart_expected = 0;
    run_model        = 0;
    cw_count         = 0;
    ready_low_pct    = 0;
    gap_pct          = 0;
    stall_phase      = 0;
    stall_spans      = 1'b0;
    reset_inputs();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // every error count, back to back
    $display("phase: 0 to 7 errors back to back");
    for (int n = 0; n <= RS_T; n++) send_codeword(n, 1'b0, 1'b0, -1);
    drain();

    // marker codewords and tag parity marks
    $display("phase: marker codewords");
    send_codeword(3, 1'b1, 1'b0, -1);
    send_codeword(0, 1'b0, 1'b1, -1);
    send_codeword(7, 1'b1, 1'b1, -1);
    send_codeword(1, 1'b0, 1'b0, -1);
    drain();

    // uncorrectable runs
    $display("phase: uncorrectable runs");
    send_codeword(9, 1'b0, 1'b0, -1);
    send_codeword(12, 1'b0, 1'b0, -1);
    send_codeword(2, 1'b0, 1'b0, -1);
    for (int i = 0; i < 7; i++) send_codeword(10 + i, 1'b0, 1'b0, -1);
    drain();

    $display("phase: bypass indication");
    fec_cfg.bypass_ind = 1'b1;
    for (int i = 0; i < 4; i++) send_codeword(20, 1'b0, 1'b0, -1);
    send_codeword(4, 1'b0, 1'b0, -1);
    drain();
    fec_cfg.bypass_ind = 1'b0;

    $display("phase: bypass correction");
    fec_cfg.bypass_corr = 1'b1;
    send_codeword(0, 1'b0, 1'b0, -1);
    send_codeword(1, 1'b1, 1'b0, -1);
    send_codeword(5, 1'b0, 1'b0, -1);
    drain();
    fec_cfg.bypass_corr = 1'b0;

    $display("phase: buffer parity");
    send_codeword(2, 1'b0, 1'b0, 0);
    send_codeword(0, 1'b0, 1'b0, 19);
    send_codeword(6, 1'b0, 1'b0, 11);
    send_codeword(1, 1'b0, 1'b0, -1);
    drain();

    $display("phase: random at line rate with backpressure");
    ready_low_pct = 25;
    gap_pct       = 33;
    for (int i = 0; i < 60; i++) begin
      int n;
      n = $urandom_range(99) < 10 ? $urandom_range(15, 8) : $urandom_range(RS_T);
      send_codeword(n, $urandom_range(9) == 0, $urandom_range(9) == 0, -1);
    end
    drain();

    $display("phase: line rate with output stalls of %0d cycles", STALL_SPAN);
    ready_low_pct = 0;
    stall_spans   = 1'b1;
    for (int i = 0; i < 40; i++) begin
      send_codeword($urandom_range(RS_T), $urandom_range(9) == 0, 1'b0, -1);
    end
    drain();
    stall_spans = 1'b0;

    $display("phase: clear and reset in mid-codeword");
    ready_low_pct = 0;
    gap_pct       = 0;
    send_codeword(3, 1'b0, 1'b0, -1);
    send_codeword(5, 1'b0, 1'b0, -1);
    send_partial(0, 7);
    pulse_clear();
    send_codeword(4, 1'b1, 1'b0, -1);
    send_codeword(1, 1'b0, 1'b0, -1);
    drain();
    send_codeword(6, 1'b0, 1'b0, -1);
    send_partial(0, 13);
    rst_n     <= 1'b0;
    row_valid <= 1'b0;
    @(posedge clk);
    exp_words.delete();
    exp_evts.delete();
    exp_mrks.delete();
    run_model = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    send_codeword(2, 1'b0, 1'b0, -1);
    send_codeword(0, 1'b1, 1'b0, -1);
    drain();

    $display("phase: rows without their row 0, and a codeword cut by a row 0");
    send_partial(0, 5);
    pulse_clear();
    send_partial(7, 13);
    send_codeword(3, 1'b0, 1'b0, -1);
    send_partial(0, 10);
    send_codeword(7, 1'b1, 1'b0, -1);
    send_codeword(0, 1'b0, 1'b0, -1);
    drain();

    $display("phase: random back to back");
    for (int i = 0; i < 60; i++) begin
      send_codeword($urandom_range(RS_T), $urandom_range(9) == 0, 1'b0, -1);
    end
    drain();

    if (perrs_seen != perr_expected) begin
      fail($sformatf("%0d parity pulses, expected %0d", perrs_seen, perr_expected));
    end
    if (restarts_seen != restart_expected) begin
      fail($sformatf("%0d restarts, expected %0d", restarts_seen, restart_expected));
    end
    $display("codewords %0d blocks %0d results %0d restarts %0d parity %0d", cw_count, words_seen,
             evts_seen, restarts_seen, perrs_seen);
    end_test();
  end

  initial begin
    repeat (WATCHDOG) @(posedge clk);
    $display("ERROR: watchdog");
    $finish;
  end

endmodule
