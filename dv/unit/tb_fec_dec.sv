// ============================================================================
// tb_fec_dec.sv : unit testbench of the RS-FEC decoder
// ============================================================================

`timescale 1ns / 1ps

module tb;
  import mtsu_pkg::*;

  // ==========================================================================
  // Model imports
  // ==========================================================================

  import "DPI-C" function void mtsu_rs_encode(inout shortint unsigned cw[RS_N]);
  import "DPI-C" function int mtsu_rs_decode_fields(
    inout  shortint unsigned cw        [RS_N],
    input  int               bypass_corr,
    output int               pos       [RS_T],
    output shortint unsigned value     [RS_T],
    output int               lane_count[FEC_LANES]
  );
  import "DPI-C" function int mtsu_rs_fill(
    inout shortint unsigned cw [RS_N],
    input int               pos[RS_PARITY]
  );
  import "DPI-C" function void mtsu_rs_chunk(
    input  shortint unsigned cw  [RS_N],
    input  int               lane,
    input  int               row,
    output longint unsigned  low,
    output int               high
  );
  import "DPI-C" function void mtsu_rs_bits(
    input  shortint unsigned cw   [RS_N],
    input  int               first,
    input  int               count,
    output longint unsigned  words[5]
  );

  localparam int RS_CLEAN = 0;
  localparam int RS_CORRECTED = 1;
  localparam int RS_UNCORRECTABLE = 2;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam realtime CLK_PERIOD = 1.739ns;
  localparam int MAX_ERRORS = 30;
  localparam int STALL_LIMIT = 3000;
  localparam int RESTART_WINDOW = 8;
  localparam int XC_WORDS = 5;
  localparam int AM_SYMBOLS = (AM_GROUP_W + SYM_W - 1) / SYM_W;
  localparam int LINE_PERIOD = 30;
  localparam int DRAIN_QUIET = 300;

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

  bind mtsu_ram_1r1w tb_fec_dec_probe #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_probe (
      .clk  (clk),
      .we   (we),
      .waddr(waddr)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = !clk;
  end

  // ==========================================================================
  // Codewords
  // ==========================================================================

  typedef shortint unsigned symbols_t[RS_N];

  typedef enum int {
    KIND_CLEAN,
    KIND_SYMBOLS,
    KIND_HEAVY,
    KIND_NEAR,
    KIND_BURST,
    KIND_LANE_BURST,
    KIND_PARITY,
    KIND_COUNT
  } kind_e;

  class codeword_c;
    int               number;
    kind_e            kind;
    bit               marker;
    symbols_t         sent;
    symbols_t         clean;
    symbols_t         fixed;
    int               outcome;
    int               fix_pos   [RS_T];
    shortint unsigned fix_value [RS_T];
    int               lane_count[FEC_LANES];
    fec_chunk_t       meta      [CW_ROWS][FEC_LANES];
    bit               buffer_perr;
    bit               restart;
    fec_cfg_t         cfg;
    int               next_slot;
    int               mismatches;
    longint           row_cycle [CW_ROWS];
  endclass

  // ==========================================================================
  // Shared state
  // ==========================================================================

  longint    cycle;
  int        errors;
  string     case_name;
  string     phase;
  int        codeword_number;
  int        uncorrectable_run;

  codeword_c word_q[$];
  codeword_c event_q[$];

  // restart matching
  longint    restart_due[$];
  longint    restart_early[$];

  // output handshake history
  logic      last_valid;
  logic      last_ready;
  fec_word_t last_out;
  logic      last_clear;

  // parity injection, reached from the probe in every RAM wrapper
  bit        parity_armed;
  int        parity_bit;
  int        parity_writes;
  int        parity_expected;
  int        parity_seen;

  longint    last_progress;
  longint    last_whole;
  bit        ready_random;

  // summary counts
  int        sent_by_kind    [KIND_COUNT];
  int        sent_by_outcome [3];
  int        sent_markers;
  int        miscorrections;
  int        blocks_checked;
  int        events_checked;
  int        marks_checked;
  int        restarts_seen;
  int        clears;
  int        resets;
  int        flushed;

  function automatic void fail(input string msg);
    $display("ERROR: cycle %0d, %s, %s: %s", cycle, case_name, phase, msg);
    errors++;
    if (errors > MAX_ERRORS) begin
      $display("ERROR: too many errors, stopping");
      $finish;
    end
  endfunction

  function automatic string kind_name(input kind_e kind);
    string names[KIND_COUNT] = '{
        "clean",
        "symbol errors",
        "8 to 20 errors",
        "near another codeword",
        "burst",
        "lane burst",
        "buffer parity"
    };
    return names[kind];
  endfunction

  function automatic string outcome_name(input int outcome);
    string names[3] = '{"clean", "corrected", "uncorrectable"};
    return names[outcome];
  endfunction

  // Stimulus of one codeword for an error report.
  function automatic string describe(input codeword_c cw);
    /*verilator no_inline_task*/
    string text;
    int    shown;
    int    total;
    longint gap;
    text = $sformatf("codeword %0d (%s%s, bypass_corr %0b, bypass_ind %0b, model %s", cw.number,
                     kind_name(cw.kind), cw.marker ? ", marker" : "", cw.cfg.bypass_corr,
                     cw.cfg.bypass_ind, outcome_name(cw.outcome));
    if (cw.buffer_perr) begin
      text = {text, ", buffer parity flip"};
    end
    text = {text, "), errors at"};
    shown = 0;
    total = 0;
    for (int i = 0; i < RS_N; i++) begin
      if (cw.sent[i] != cw.clean[i]) begin
        total++;
        if (shown < 24) begin
          text = {text, $sformatf(" %0d:%03h", i, cw.sent[i] ^ cw.clean[i])};
          shown++;
        end
      end
    end
    if (total > shown) begin
      text = {text, $sformatf(" and %0d more", total - shown)};
    end
    if (total == 0) begin
      text = {text, " none"};
    end
    text = {text, ", row gaps"};
    for (int r = 1; r < CW_ROWS; r++) begin
      gap = cw.row_cycle[r] - cw.row_cycle[r-1] - 1;
      text = {text, $sformatf(" %0d", gap)};
    end
    return text;
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic int pick_position(input int mode);
    case (mode)
      0: return $urandom_range(AM_SYMBOLS - 1, 0);
      1: return $urandom_range(RS_N - 1, RS_K);
      default: return $urandom_range(RS_N - 1, 0);
    endcase
  endfunction

  // Random message and chunk fields. This and the other large functions are
  // kept out of line, because copies at every call site make the C++ build
  // of the testbench take many minutes.
  function automatic void fill_codeword(input codeword_c cw);
    /*verilator no_inline_task*/
    symbols_t message;
    for (int i = 0; i < RS_N; i++) begin
      message[i] = (i < RS_K) ? shortint'($urandom_range(2 ** SYM_W - 1, 0)) : 16'd0;
    end
    mtsu_rs_encode(message);
    cw.clean = message;
    cw.sent  = message;
    for (int r = 0; r < CW_ROWS; r++) begin
      for (int x = 0; x < FEC_LANES; x++) begin
        cw.meta[r][x].blk   = '0;
        cw.meta[r][x].tag   = TAG_W'($urandom);
        cw.meta[r][x].phys  = LANE_W'($urandom);
        cw.meta[r][x].depth = CDEPTH_W'($urandom);
        cw.meta[r][x].perr  = ($urandom_range(99, 0) < 3);
      end
    end
  endfunction

  function automatic codeword_c new_codeword(input kind_e kind, input bit marker);
    codeword_c cw = new();
    cw.number = codeword_number++;
    cw.kind   = kind;
    cw.marker = marker;
    cw.cfg    = fec_cfg;
    fill_codeword(cw);
    return cw;
  endfunction

  // n symbol errors at distinct positions, some aimed at the marker group
  // and the parity
  function automatic void add_symbol_errors(input codeword_c cw, input int n);
    bit used[RS_N];
    int p;
    int mode;
    mode = $urandom_range(5, 0);
    for (int k = 0; k < n; k++) begin
      do begin
        p = pick_position((mode <= 1 && $urandom_range(1, 0) == 1) ? mode : 2);
      end while (used[p]);
      used[p] = 1'b1;
      cw.sent[p] ^= shortint'($urandom_range(2 ** SYM_W - 1, 1));
    end
  endfunction

  // A codeword d of weight 15 or more is built from a random support, and
  // all but u of its symbols are added, so that the word sits 8 to 20
  // symbols from the sent codeword and u from another.
  function automatic void add_near_codeword(input codeword_c cw);
    symbols_t other;
    int       support[$];
    int       fill_pos[RS_PARITY];
    int       u;
    int       m;
    int       p;
    int       kept;
    bit       used[RS_N];
    u = $urandom_range(RS_T, 1);
    m = $urandom_range(20 + u, (8 + u > 15) ? 8 + u : 15);
    while (support.size() < m) begin
      p = $urandom_range(RS_N - 1, 0);
      if (!used[p]) begin
        used[p] = 1'b1;
        support.push_back(p);
      end
    end
    foreach (other[i]) other[i] = 0;
    for (int k = RS_PARITY; k < m; k++) begin
      other[support[k]] = shortint'($urandom_range(2 ** SYM_W - 1, 1));
    end
    for (int k = 0; k < RS_PARITY; k++) begin
      fill_pos[k] = support[k];
    end
    if (mtsu_rs_fill(other, fill_pos) != 0) begin
      fail("stimulus: erasure fill failed");
    end
    kept = 0;
    support.shuffle();
    foreach (support[k]) begin
      if (other[support[k]] == 0) continue;
      if (kept < u) begin
        kept++;
      end else begin
        cw.sent[support[k]] ^= other[support[k]];
      end
    end
  endfunction

  // Inverts the first and last bit of a burst and random bits between,
  // in codeword bit order or along one FEC lane.
  function automatic void add_burst(input codeword_c cw, input bit on_lane, input int length);
    int first;
    int lane;
    int b;
    int q;
    lane  = $urandom_range(FEC_LANES - 1, 0);
    first = $urandom_range((on_lane ? CW_BITS / FEC_LANES : CW_BITS) - length, 0);
    for (int k = 0; k < length; k++) begin
      if (k != 0 && k != length - 1 && $urandom_range(1, 0) == 0) continue;
      if (on_lane) begin
        q = first + k;
        b = (4 * (q / SYM_W) + lane) * SYM_W + q % SYM_W;
      end else begin
        b = first + k;
      end
      cw.sent[b/SYM_W] ^= shortint'(1 << (b % SYM_W));
    end
  endfunction

  // Expected result from the model, and the run of uncorrectable codewords
  // in stream order.
  function automatic void model_decode(input codeword_c cw);
    /*verilator no_inline_task*/
    symbols_t         fixed;
    int               fix_pos   [RS_T];
    shortint unsigned fix_value [RS_T];
    int               lane_count[FEC_LANES];
    fixed = cw.sent;
    cw.outcome = mtsu_rs_decode_fields(fixed, int'(cw.cfg.bypass_corr), fix_pos, fix_value,
                                       lane_count);
    cw.fixed = fixed;
    cw.fix_pos = fix_pos;
    cw.fix_value = fix_value;
    cw.lane_count = lane_count;
  endfunction

  function automatic void predict(input codeword_c cw);
    model_decode(cw);
    if (cw.outcome == RS_UNCORRECTABLE) begin
      uncorrectable_run++;
    end else begin
      uncorrectable_run = 0;
    end
    cw.restart = 1'b0;
    if (!cw.cfg.bypass_ind && uncorrectable_run == 3) begin
      cw.restart = 1'b1;
      uncorrectable_run = 0;
    end
    if (cw.outcome == RS_CORRECTED) begin
      for (int i = 0; i < RS_N; i++) begin
        if (cw.fixed[i] != cw.clean[i]) begin
          miscorrections++;
          break;
        end
      end
    end
  endfunction

  function automatic codeword_c make(input kind_e kind, input bit marker, input int amount = -1);
    codeword_c cw = new_codeword(kind, marker);
    case (kind)
      KIND_SYMBOLS: add_symbol_errors(cw, (amount < 0) ? $urandom_range(RS_T, 1) : amount);
      KIND_HEAVY:   add_symbol_errors(cw, (amount < 0) ? $urandom_range(20, 8) : amount);
      KIND_NEAR:    add_near_codeword(cw);
      KIND_BURST:   add_burst(cw, 1'b0, (amount < 0) ? $urandom_range(90, 1) : amount);
      KIND_LANE_BURST: add_burst(cw, 1'b1, (amount < 0) ? $urandom_range(90, 1) : amount);
      default: ;
    endcase
    return cw;
  endfunction

  // ==========================================================================
  // Driver
  // ==========================================================================

  function automatic fec_row_t row_of(input codeword_c cw, input int r);
    /*verilator no_inline_task*/
    fec_row_t        value;
    longint unsigned low;
    int              high;
    symbols_t        sent;
    sent = cw.sent;
    value.am  = cw.marker;
    value.row = ROW_W'(r);
    for (int x = 0; x < FEC_LANES; x++) begin
      mtsu_rs_chunk(sent, x, r, low, high);
      value.chunk[x]     = cw.meta[r][x];
      value.chunk[x].blk = block_t'({high[1:0], low});
    end
    return value;
  endfunction

  task automatic idle(input int n);
    row_valid = 1'b0;
    repeat (n) @(negedge clk);
  endtask

  // Sends rows first to last; the codeword is expected once its last row
  // has gone. Tasks start and end at a falling edge.
  task automatic send(input codeword_c cw, input int gap_percent = 0, input int max_gap = 3,
                      input int first = 0, input int last = CW_ROWS - 1,
                      input int parity_row = -1);
    for (int r = first; r <= last; r++) begin
      if (gap_percent > 0 && $urandom_range(99, 0) < gap_percent) begin
        idle($urandom_range(max_gap, 1));
      end
      row_valid = 1'b1;
      row       = row_of(cw, r);
      cw.row_cycle[r] = cycle + 1;
      if (r == parity_row) begin
        arm_parity(cw);
      end
      if (r == CW_ROWS - 1) begin
        expect_codeword(cw);
      end
      @(negedge clk);
    end
    row_valid = 1'b0;
  endtask

  function automatic void expect_codeword(input codeword_c cw);
    last_whole = cycle + 1;
    predict(cw);
    cw.next_slot = cw.marker ? AM_XC : 0;
    word_q.push_back(cw);
    event_q.push_back(cw);
    sent_by_kind[cw.kind]++;
    sent_by_outcome[cw.outcome]++;
    if (cw.marker) sent_markers++;
    if (cw.buffer_perr) parity_expected++;
  endfunction

  function automatic void arm_parity(input codeword_c cw);
    cw.buffer_perr = 1'b1;
    parity_bit     = $urandom_range(32'h3fff_ffff, 0);
    parity_armed   = 1'b1;
  endfunction

  // Paced sending: a codeword starts LINE_PERIOD cycles or more after the
  // one before, on average, so the output keeps up with ready low one
  // cycle in four.
  task automatic send_paced(input codeword_c cw, input int period, input int gap_percent);
    longint start;
    start = cycle;
    send(cw, gap_percent, 3);
    while (cycle + 1 < start + period) @(negedge clk);
  endtask

  task automatic wait_drained(input int quiet = 20);
    longint start;
    start = cycle;
    while (word_q.size() != 0 || event_q.size() != 0 || restart_due.size() != 0) begin
      @(negedge clk);
      if (cycle - start > 20 * STALL_LIMIT) begin
        fail($sformatf("drain: %0d codewords still expected", event_q.size()));
        word_q.delete();
        event_q.delete();
        break;
      end
    end
    repeat (quiet) @(negedge clk);
  endtask

  task automatic set_cfg(input bit bypass_corr, input bit bypass_ind);
    wait_drained();
    fec_cfg.bypass_corr = bypass_corr;
    fec_cfg.bypass_ind  = bypass_ind;
    repeat (4) @(negedge clk);
  endtask

  // ==========================================================================
  // Output checks
  // ==========================================================================

  function automatic logic [XC_W-1:0] expected_xc(input codeword_c cw, input int slot);
    /*verilator no_inline_task*/
    longint unsigned  words[XC_WORDS];
    logic [XC_W-1:0]  xc;
    symbols_t         fixed;
    fixed = cw.fixed;
    mtsu_rs_bits(fixed, slot * XC_W, XC_W, words);
    for (int k = 0; k < XC_W; k++) begin
      xc[k] = words[k/64][k%64];
    end
    return xc;
  endfunction

  function automatic void check_word();
    codeword_c cw;
    fec_word_t want;
    int        slot;
    bit        uncorrectable;
    bit        want_mark;
    string     seen;
    int        shown;
    if (word_q.size() == 0) begin
      fail($sformatf("block idx %0d with no codeword in flight (stale or extra)", out.idx));
      return;
    end
    cw   = word_q[0];
    slot = cw.next_slot;
    uncorrectable = (cw.outcome == RS_UNCORRECTABLE);
    want.xc    = expected_xc(cw, slot);
    want.idx   = XC_IDX_W'(slot);
    want.am    = cw.marker && (slot == AM_XC);
    want.err   = (uncorrectable && !cw.cfg.bypass_ind) || cw.buffer_perr;
    want.bad   = uncorrectable || cw.buffer_perr || cw.meta[0][0].perr;
    want.tag   = cw.meta[0][0].tag;
    want.phys  = cw.meta[0][0].phys;
    want.depth = cw.meta[0][0].depth;
    // The inverted buffer bit may land in the data or the chunk fields of
    // the codeword, whose blocks are all errors, so only the marks count.
    if (cw.buffer_perr) begin
      want.xc    = out.xc;
      want.tag   = out.tag;
      want.phys  = out.phys;
      want.depth = out.depth;
    end
    if ($isunknown(out)) begin
      fail({"block has unknown bits, ", describe(cw)});
    end else if (out !== want) begin
      seen = "";
      if (out.xc !== want.xc) begin
        seen = {seen, " xc differs in codeword bits"};
        shown = 0;
        for (int k = 0; k < XC_W && shown < 16; k++) begin
          if (out.xc[k] !== want.xc[k]) begin
            seen = {seen, $sformatf(" %0d", slot * XC_W + k)};
            shown++;
          end
        end
      end
      if (out.idx !== want.idx) seen = {seen, $sformatf(" idx %0d (want %0d)", out.idx, want.idx)};
      if (out.am !== want.am) seen = {seen, $sformatf(" am %0b", out.am)};
      if (out.err !== want.err) seen = {seen, $sformatf(" err %0b", out.err)};
      if (out.bad !== want.bad) seen = {seen, $sformatf(" bad %0b", out.bad)};
      if (out.tag !== want.tag) seen = {seen, $sformatf(" tag %h (want %h)", out.tag, want.tag)};
      if (out.phys !== want.phys) seen = {seen, $sformatf(" phys %0d", out.phys)};
      if (out.depth !== want.depth) seen = {seen, $sformatf(" depth %0d", out.depth)};
      cw.mismatches++;
      if (cw.mismatches <= 2) begin
        fail($sformatf("slot %0d:%s, %s", slot, seen, describe(cw)));
      end
    end

    // marker chunks with slot 5 of a marker codeword
    want_mark = cw.marker && (slot == AM_XC);
    if (mrk_valid !== want_mark) begin
      fail($sformatf("slot %0d: mrk_valid %0b, %s", slot, mrk_valid, describe(cw)));
    end else if (want_mark && !cw.buffer_perr) begin
      for (int x = 0; x < FEC_LANES; x++) begin
        if (mrk.tag[x] !== cw.meta[0][x].tag || mrk.phys[x] !== cw.meta[0][x].phys
            || mrk.depth[x] !== cw.meta[0][x].depth || mrk.perr[x] !== cw.meta[0][x].perr) begin
          fail($sformatf("marker chunk of FEC lane %0d: tag %h phys %0d depth %0d perr %0b, want %h %0d %0d %0b, %s",
                         x, mrk.tag[x], mrk.phys[x], mrk.depth[x], mrk.perr[x],
                         cw.meta[0][x].tag, cw.meta[0][x].phys, cw.meta[0][x].depth,
                         cw.meta[0][x].perr, describe(cw)));
        end
      end
      marks_checked++;
    end

    blocks_checked++;
    cw.next_slot++;
    if (cw.next_slot == CW_XC) begin
      if (cw.mismatches > 2) begin
        fail($sformatf("codeword %0d: %0d blocks mismatched in all", cw.number, cw.mismatches));
      end
      void'(word_q.pop_front());
    end
  endfunction

  function automatic void check_event();
    codeword_c cw;
    bit        corrected;
    bit        uncorrectable;
    bit        bad_sym;
    if (event_q.size() == 0) begin
      fail("done with no codeword in flight (stale or extra)");
      return;
    end
    cw = event_q.pop_front();
    corrected     = (cw.outcome == RS_CORRECTED);
    uncorrectable = (cw.outcome == RS_UNCORRECTABLE);
    bad_sym = 1'b0;
    for (int x = 0; x < FEC_LANES; x++) begin
      if (evt.sym[x] !== CERR_W'(corrected ? cw.lane_count[x] : 0)) bad_sym = 1'b1;
    end
    if ($isunknown(evt) || evt.corrected !== corrected || evt.uncorrectable !== uncorrectable
        || bad_sym) begin
      fail($sformatf("done: corrected %0b uncorrectable %0b sym %0d %0d %0d %0d, want %0b %0b %0d %0d %0d %0d, %s",
                     evt.corrected, evt.uncorrectable, evt.sym[0], evt.sym[1], evt.sym[2],
                     evt.sym[3], corrected, uncorrectable,
                     corrected ? cw.lane_count[0] : 0, corrected ? cw.lane_count[1] : 0,
                     corrected ? cw.lane_count[2] : 0, corrected ? cw.lane_count[3] : 0,
                     describe(cw)));
    end
    if (cw.restart) begin
      if (restart_early.size() != 0) begin
        void'(restart_early.pop_front());
      end else begin
        restart_due.push_back(cycle);
      end
    end
    events_checked++;
  endfunction

  function automatic void check_restart();
    if (restart === 1'b1) begin
      restarts_seen++;
      if (restart_due.size() != 0) begin
        void'(restart_due.pop_front());
      end else begin
        restart_early.push_back(cycle);
      end
    end
    if (restart_due.size() != 0 && cycle - restart_due[0] > RESTART_WINDOW) begin
      fail($sformatf("no restart within %0d cycles of the third uncorrectable codeword in a row (done at cycle %0d)",
                     RESTART_WINDOW, restart_due[0]));
      void'(restart_due.pop_front());
    end
    if (restart_early.size() != 0 && cycle - restart_early[0] > RESTART_WINDOW) begin
      fail($sformatf("restart at cycle %0d without a third uncorrectable codeword in a row",
                     restart_early[0]));
      void'(restart_early.pop_front());
    end
  endfunction

  function automatic void drop_in_flight();
    flushed += event_q.size();
    word_q.delete();
    event_q.delete();
    restart_due.delete();
    restart_early.delete();
    uncorrectable_run = 0;
  endfunction

  // With random initial values rst_n may start low and never fall, so the
  // flops are reset only by the first clock edge, and the outputs are
  // checked from the edge after it.
  bit reset_fell;
  int reset_cycles;

  always @(negedge rst_n) begin
    drop_in_flight();
    parity_armed = 1'b0;
    reset_fell   = 1'b1;
  end

  always @(posedge clk) begin : p_monitor
    cycle++;
    if (rst_n !== 1'b1) begin
      if ((reset_fell || reset_cycles > 0)
          && (out_valid !== 1'b0 || mrk_valid !== 1'b0 || evt.done !== 1'b0 || restart !== 1'b0
              || perr !== 1'b0)) begin
        fail("outputs not low in reset");
      end
      reset_cycles++;
      last_valid = 1'b0;
      last_clear = 1'b0;
      last_progress = cycle;
    end else begin
      reset_fell   = 1'b0;
      reset_cycles = 0;
      if ($isunknown({out_valid, mrk_valid, evt.done, restart, perr})) begin
        fail("output valid or pulse unknown");
      end

      // a block offered and not taken must stay
      if (last_valid && !last_ready && !last_clear) begin
        if (out_valid !== 1'b1) begin
          fail("out_valid fell before the transfer");
        end else if (out !== last_out) begin
          fail("out changed while out_valid was high and out_ready low");
        end
      end

      if (out_valid === 1'b1 && out_ready === 1'b1) begin
        check_word();
        last_progress = cycle;
      end else if (mrk_valid === 1'b1 && !(out_valid === 1'b1 && out.am === 1'b1)) begin
        fail("mrk_valid without slot 5 of a marker codeword");
      end
      if (evt.done === 1'b1) begin
        check_event();
        last_progress = cycle;
      end
      check_restart();
      if (perr === 1'b1) begin
        parity_seen++;
      end

      // watchdog
      if ((word_q.size() != 0 || event_q.size() != 0) && cycle - last_progress > STALL_LIMIT) begin
        fail($sformatf("watchdog: no output for %0d cycles with %0d codewords in flight",
                       STALL_LIMIT, event_q.size()));
        $finish;
      end
      if (word_q.size() == 0 && event_q.size() == 0) begin
        last_progress = cycle;
      end

      last_valid = out_valid;
      last_ready = out_ready;
      last_out   = out;
      last_clear = clear;
      if (clear === 1'b1) begin
        drop_in_flight();
      end
    end
  end

  // out_ready low about one cycle in four when random
  always @(negedge clk) begin
    out_ready <= ready_random ? ($urandom_range(3, 0) != 0) : 1'b1;
  end

  // ==========================================================================
  // Phases
  // ==========================================================================

  function automatic bit marker_next(input int every);
    return ($urandom_range(every - 1, 0) == 0);
  endfunction

  // First codewords: each class once, errors at the edges of the codeword.
  task automatic phase_directed();
    codeword_c cw;
    int        edge_pos[] = '{0, 1, 2, 3, 127, 128, 129, 512, 513, 514, 515, 524, 525, 526, 527};
    phase = "directed";
    send(make(KIND_CLEAN, 1'b0));
    send(make(KIND_CLEAN, 1'b1));
    idle(100);
    foreach (edge_pos[i]) begin
      for (int marker = 0; marker < 2; marker++) begin
        cw = new_codeword(KIND_SYMBOLS, marker[0]);
        cw.sent[edge_pos[i]] ^= shortint'(1 << (i % SYM_W));
        send(cw);
      end
    end
    for (int n = 0; n <= RS_T + 1; n++) begin
      send(make((n == 0) ? KIND_CLEAN : (n <= RS_T) ? KIND_SYMBOLS : KIND_HEAVY, n[0], n));
    end
    cw = new_codeword(KIND_SYMBOLS, 1'b0);
    for (int i = 0; i < RS_T; i++) begin
      cw.sent[RS_K+2*i] ^= 10'h3ff;
    end
    send(cw);
    wait_drained();
  endtask

  // Random 0 to 7 symbol errors, with row gaps, ready low at random and
  // marker codewords every few codewords.
  task automatic phase_random(input int count);
    phase = "random 0 to 7";
    ready_random = 1'b1;
    for (int i = 0; i < count; i++) begin
      send_paced(make((i % 8 == 0) ? KIND_CLEAN : KIND_SYMBOLS, marker_next(4), i % 8),
                 ($urandom_range(9, 0) == 0) ? CW_ROWS : $urandom_range(LINE_PERIOD + 6, LINE_PERIOD),
                 10);
    end
    wait_drained();
  endtask

  // 8 to 20 errors, near codewords and bursts, mixed with clean codewords
  // so that runs of uncorrectable codewords start and end.
  task automatic phase_heavy(input int count);
    kind_e kind;
    int    pick;
    phase = "8 to 20 errors and bursts";
    ready_random = 1'b1;
    for (int i = 0; i < count; i++) begin
      pick = $urandom_range(9, 0);
      kind = (pick < 3) ? KIND_HEAVY : (pick < 5) ? KIND_NEAR : (pick < 7) ? KIND_BURST
           : (pick < 8) ? KIND_LANE_BURST : (pick < 9) ? KIND_SYMBOLS : KIND_CLEAN;
      send_paced(make(kind, marker_next(4)), $urandom_range(LINE_PERIOD + 6, LINE_PERIOD), 10);
    end
    wait_drained();
  endtask

  // One row per cycle with no gap between codewords and out_ready high.
  task automatic phase_back_to_back(input int count);
    int    pick;
    kind_e kind;
    phase = "back to back";
    ready_random = 1'b0;
    for (int i = 0; i < count; i++) begin
      pick = $urandom_range(9, 0);
      kind = (pick < 2) ? KIND_CLEAN : (pick < 8) ? KIND_SYMBOLS : KIND_HEAVY;
      send(make(kind, marker_next(5)));
    end
    wait_drained();
    ready_random = 1'b1;
  endtask

  // A bit of the codeword buffer inverted after a row is written. The
  // codewords around it are clean.
  task automatic phase_parity(input int count);
    codeword_c cw;
    longint    start;
    phase = "buffer parity";
    ready_random = 1'b0;
    for (int i = 0; i < count; i++) begin
      parity_writes = 0;
      send(make(KIND_CLEAN, 1'b0));
      cw = make(KIND_CLEAN, i[0]);
      cw.kind = KIND_PARITY;
      if (i == count - 1) begin
        add_symbol_errors(cw, 3);
      end
      send(cw, 0, 1, 0, CW_ROWS - 1, 8);
      send(make(KIND_SYMBOLS, 1'b0));
      start = cycle;
      while (parity_armed && cycle - start < 200) @(negedge clk);
      if (parity_armed) begin
        fail("no codeword buffer write reached the parity injection hook");
        parity_armed = 1'b0;
      end
      wait_drained();
    end
    ready_random = 1'b1;
  endtask

  // Bypass settings, each with every class of codeword.
  task automatic phase_bypass(input bit bypass_corr, input bit bypass_ind, input int count);
    int    pick;
    kind_e kind;
    set_cfg(bypass_corr, bypass_ind);
    phase = $sformatf("bypass_corr %0b bypass_ind %0b", bypass_corr, bypass_ind);
    ready_random = 1'b1;
    send(make(KIND_CLEAN, 1'b0));
    for (int i = 0; i < count; i++) begin
      pick = $urandom_range(9, 0);
      kind = (pick < 3) ? KIND_CLEAN : (pick < 6) ? KIND_SYMBOLS : (pick < 8) ? KIND_HEAVY
           : (pick < 9) ? KIND_NEAR : KIND_BURST;
      send_paced(make(kind, marker_next(4)), $urandom_range(LINE_PERIOD + 6, LINE_PERIOD), 10);
    end
    wait_drained();
  endtask

  // Reset or clear in the middle of a codeword, with blocks waiting behind
  // out_ready, then a new codeword in the first cycle after.
  task automatic phase_interrupt(input int count);
    int    pick;
    kind_e kind;
    int    last_row;
    int    run;
    phase = "reset and clear";
    for (int i = 0; i < count; i++) begin
      ready_random = 1'b1;
      run = 0;

      // the first codeword after a reset or clear decodes
      send_paced(make(KIND_SYMBOLS, marker_next(3)), $urandom_range(LINE_PERIOD + 6, CW_ROWS), 5);
      repeat ($urandom_range(3, 0)) begin
        pick = $urandom_range(9, 0);
        kind = (pick < 2) ? KIND_CLEAN : (pick < 7 || run == 2) ? KIND_SYMBOLS : KIND_HEAVY;
        run  = (kind == KIND_HEAVY) ? run + 1 : 0;
        send_paced(make(kind, marker_next(3)), $urandom_range(LINE_PERIOD + 6, LINE_PERIOD), 5);
      end

      // the cut codeword, with output held back for a while
      last_row = $urandom_range(CW_ROWS - 1, 0);
      send(make(KIND_SYMBOLS, marker_next(3)), 5, 3, 0, last_row);
      if ($urandom_range(1, 0) == 1) begin
        ready_random = 1'b0;
        force out_ready = 1'b0;
        repeat ($urandom_range(60, 1)) @(negedge clk);
        release out_ready;
      end
      repeat ($urandom_range(2, 0) * $urandom_range(40, 0)) @(negedge clk);

      if ($urandom_range(1, 0) == 1) begin
        clears++;
        $display("cycle %0d: clear, codeword %0d cut after row %0d, %0d cycles after the last whole one",
                 cycle + 1, codeword_number - 1, last_row, cycle + 1 - last_whole);
        clear = 1'b1;
        @(negedge clk);
        clear = 1'b0;
      end else begin
        resets++;
        $display("cycle %0d: reset, codeword %0d cut after row %0d, %0d cycles after the last whole one",
                 cycle + 1, codeword_number - 1, last_row, cycle + 1 - last_whole);
        #($urandom_range(600, 100) * 1ps);
        rst_n = 1'b0;
        repeat ($urandom_range(4, 1)) @(negedge clk);
        rst_n = 1'b1;
      end
    end
    ready_random = 1'b1;
    send(make(KIND_SYMBOLS, 1'b0));
    wait_drained();
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  `include "tb_fec_dec_common.svh"

  task automatic summary();
    $display("codewords sent: %0d clean, %0d corrected, %0d uncorrectable, %0d markers",
             sent_by_outcome[RS_CLEAN], sent_by_outcome[RS_CORRECTED],
             sent_by_outcome[RS_UNCORRECTABLE], sent_markers);
    $display("by stimulus: %0d clean, %0d with 1 to 7 errors, %0d with 8 to 20, %0d near a codeword (%0d miscorrected), %0d bursts, %0d lane bursts, %0d buffer parity",
             sent_by_kind[KIND_CLEAN], sent_by_kind[KIND_SYMBOLS], sent_by_kind[KIND_HEAVY],
             sent_by_kind[KIND_NEAR], miscorrections, sent_by_kind[KIND_BURST],
             sent_by_kind[KIND_LANE_BURST], sent_by_kind[KIND_PARITY]);
    $display("checked: %0d blocks, %0d results, %0d marker sets, %0d restarts, %0d parity pulses",
             blocks_checked, events_checked, marks_checked, restarts_seen, parity_seen);
    $display("interrupts: %0d clears, %0d resets, %0d codewords dropped in flight", clears,
             resets, flushed);
  endtask

  initial begin
    int count;

    read_seed();
    case_name = "main";
    void'($value$plusargs("case=%s", case_name));
    count = 10000;
    void'($value$plusargs("codewords=%d", count));

    reset_inputs();
    ready_random = 1'b0;
    parity_armed = 1'b0;
    phase        = "reset";
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);

    case (case_name)
      "main": begin
        phase_directed();
        phase_random(count / 2);
        phase_back_to_back(count / 20);
        phase_parity(4);
      end
      "heavy": begin
        phase_heavy(count / 10);
      end
      "bypass": begin
        phase_bypass(1'b1, 1'b0, count / 10);
        phase_bypass(1'b0, 1'b1, count / 10);
        phase_bypass(1'b1, 1'b1, count / 20);
        phase_bypass(1'b0, 1'b0, count / 20);
      end
      "reset": begin
        phase_interrupt(count / 50);
        phase_random(count / 20);
      end
      default: fail({"unknown case ", case_name});
    endcase

    // nothing more may come out
    phase = "end";
    wait_drained(DRAIN_QUIET);
    if (parity_seen != parity_expected) begin
      fail($sformatf("%0d parity pulses for %0d codewords with a buffer parity error",
                     parity_seen, parity_expected));
    end
    if (blocks_checked == 0 || events_checked == 0) begin
      fail("nothing checked");
    end
    summary();
    end_test();
  end

endmodule

// ============================================================================
// Parity flip after a codeword buffer write
// ============================================================================

module tb_fec_dec_probe #(
    parameter  int WIDTH  = 32,
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input logic              clk,
    input logic              we,
    input logic [ADDR_W-1:0] waddr
);

  always @(posedge clk) begin : p_flip
    logic [ADDR_W-1:0] addr;
    int                bit_idx;
    if (we === 1'b1 && tb.parity_armed) begin
      tb.parity_armed = 1'b0;
      tb.parity_writes++;
      addr    = waddr;
      bit_idx = tb.parity_bit % WIDTH;
      @(negedge clk);
      mtsu_ram_1r1w.flip_bit(addr, bit_idx);
    end
  end

endmodule
