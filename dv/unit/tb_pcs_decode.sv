// ============================================================================
// tb_pcs_decode.sv : descrambler, decoder and marker removal
// ============================================================================

`timescale 1ns / 1fs

module tb_pcs_decode;
  import mtsu_pkg::*;

  localparam int WATCHDOG = 400_000;
  localparam int VALID_PCT = 85;
  localparam int ERR_PCT_X10 = 8;
  localparam int PERR_PCT_X10 = 10;
  localparam int ROUNDS = 2500;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #0.87 clk = !clk;
  end

  logic       in_valid;
  logic       in_ready;
  dsk_word_t  in_word;
  logic       aligned;
  logic       fault;
  logic       start_valid;
  start_rec_t start;
  logic       mrk_valid;
  mrk_word_t  mrk;
  logic       out_valid;
  dec_word_t  out;
  logic       blk_err;
  logic       cancel;

  mtsu_pcs_decode u_dut (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_ready   (in_ready),
    .in_word    (in_word),
    .aligned    (aligned),
    .fault      (fault),
    .start_valid(start_valid),
    .start      (start),
    .mrk_valid  (mrk_valid),
    .mrk        (mrk),
    .out_valid  (out_valid),
    .out        (out),
    .blk_err    (blk_err),
    .cancel     (cancel)
  );

  // ==========================================================================
  // Transmit side: blocks, scrambler and rounds
  // ==========================================================================

  typedef struct {
    dsk_word_t                             word;
    logic [WORD_BLOCKS-1:0][PAYLOAD_W-1:0] plain;
  } stim_t;

  typedef byte unsigned bytes_t[$];

  block_t             tx_blocks               [$];
  stim_t              stim_q                  [$];
  logic        [57:0] scr_state = '0;
  int unsigned        tag_count = 0;
  int unsigned        rounds_since_marker = 0;
  int unsigned        rounds_sent = 0;

  function automatic block_t ctrl_block(input byte unsigned block_type, input logic [55:0] rest);
    block_t b;
    b.hdr     = HDR_CTRL;
    b.payload = {rest, block_type};
    return b;
  endfunction

  function automatic block_t idle_block();
    return ctrl_block(BT_IDLE, '0);
  endfunction

  function automatic logic [7:0] term_type(input int n);
    case (n)
      0:       return BT_T0;
      1:       return BT_T1;
      2:       return BT_T2;
      3:       return BT_T3;
      4:       return BT_T4;
      5:       return BT_T5;
      6:       return BT_T6;
      default: return BT_T7;
    endcase
  endfunction

  // one frame of len bytes, then a gap
  task automatic queue_frame(input int len, input int gap);
    block_t b;
    int     full;
    int     rest;
    full = len / 8;
    rest = len % 8;
    tx_blocks.push_back(ctrl_block(BT_START, 56'hd5_5555_5555_5555));
    for (int n = 0; n < full; n++) begin
      b.hdr     = HDR_DATA;
      b.payload = {$urandom, $urandom};
      tx_blocks.push_back(b);
    end
    b = ctrl_block(term_type(rest), '0);
    for (int m = 0; m < rest; m++) begin
      b.payload[8*(m+1)+:8] = 8'($urandom);
    end
    tx_blocks.push_back(b);
    for (int g = 0; g < gap; g++) begin
      tx_blocks.push_back(idle_block());
    end
  endtask

  function automatic block_t corrupt_block(input block_t b);
    block_t c;
    c = b;
    case ($urandom_range(
      0, 4
    ))
      0:       c.hdr = 2'b00;
      1:       c.hdr = 2'b11;
      2:       c = ctrl_block(BT_IDLE, {8{7'h1e}});
      3:       c = ctrl_block(8'h2d, '0);
      default: c = idle_block();
    endcase
    return c;
  endfunction

  task automatic queue_traffic();
    int kind;
    kind = $urandom_range(0, 99);
    if (kind < 70) begin
      queue_frame($urandom_range(60, 200), $urandom_range(0, 2));
    end else if (kind < 85) begin
      queue_frame($urandom_range(0, 20), $urandom_range(0, 1));
    end else if (kind < 92) begin
      // starts back to back and empty frames
      repeat ($urandom_range(
        1, 4
      )) begin
        tx_blocks.push_back(ctrl_block(BT_START, 56'hd5_5555_5555_5555));
      end
      queue_frame(0, 0);
    end else begin
      repeat ($urandom_range(
        1, 6
      )) begin
        tx_blocks.push_back(idle_block());
      end
      tx_blocks.push_back(ctrl_block(BT_OSET, 56'h0000_0000_0000_9c));
    end
  endtask

  function automatic logic [PAYLOAD_W-1:0] scramble(input logic [PAYLOAD_W-1:0] plain);
    logic [PAYLOAD_W-1:0] s;
    for (int j = 0; j < PAYLOAD_W; j++) begin
      s[j]      = plain[j] ^ scr_state[58-39] ^ scr_state[0];
      scr_state = {s[j], scr_state[57:1]};
    end
    return s;
  endfunction

  function automatic dsk_blk_t wrap_block(input block_t b);
    dsk_blk_t d;
    d.blk         = b;
    d.tag.cycle   = CYCLE_W'(tag_count);
    d.tag.bit_ofs = BITOFS_W'($urandom);
    d.phys        = LANE_W'($urandom);
    d.depth       = DEPTH_W'($urandom);
    d.perr        = ($urandom_range(0, 999) < PERR_PCT_X10);
    tag_count++;
    return d;
  endfunction

  task automatic queue_round();
    stim_t st;
    bit    marker_round;

    marker_round        = rounds_since_marker >= 3 + $urandom_range(0, 3);
    rounds_since_marker = marker_round ? 0 : rounds_since_marker + 1;
    for (int w = 0; w < ROUND_WORDS; w++) begin
      st.word.marker = marker_round;
      st.word.word   = WORDIDX_W'(w);
      for (int i = 0; i < WORD_BLOCKS; i++) begin
        block_t b;
        if (marker_round) begin
          b.hdr       = HDR_CTRL;
          b.payload   = {$urandom, $urandom};
          st.plain[i] = b.payload;
        end else begin
          while (tx_blocks.size() == 0) begin
            queue_traffic();
          end
          b = tx_blocks.pop_front();
          if ($urandom_range(0, 999) < ERR_PCT_X10) begin
            b = corrupt_block(b);
          end
          st.plain[i] = b.payload;
          b.payload   = scramble(b.payload);
        end
        st.word.blk[i] = wrap_block(b);
      end
      stim_q.push_back(st);
    end
    rounds_sent++;
  endtask

  // ==========================================================================
  // Reference decoder, one block at a time
  // ==========================================================================

  typedef struct {
    int unsigned num;
    bytes_t      data;
    bit          err;
    bit          perr;
    bit          cancel;
  } frame_t;

  frame_t      exp_frames      [$];
  start_rec_t  exp_starts      [$];
  mrk_word_t   exp_mrks        [$];
  bit          ref_open;
  frame_t      ref_frame;
  int unsigned ref_num;
  bit          ref_ignore;
  int unsigned ref_strays;
  int unsigned ref_stray_words;

  task automatic ref_restart();
    ref_open   = 0;
    ref_num    = 0;
    ref_ignore = 1;
    exp_frames.delete();
    exp_starts.delete();
    exp_mrks.delete();
  endtask

  task automatic ref_close(input bit err);
    ref_frame.err    = err;
    ref_frame.cancel = (ref_frame.data.size() == 0);
    exp_frames.push_back(ref_frame);
    ref_open = 0;
  endtask

  task automatic ref_abort();
    if (ref_open) begin
      ref_close(1);
    end
    ref_ignore = 1;
  endtask

  task automatic ref_block(input block_t b, input logic [PAYLOAD_W-1:0] plain, input dsk_blk_t d,
                           input int unsigned lane);
    byte unsigned block_type;
    bit           bad;
    block_type = plain[7:0];
    if (ref_open && d.perr) begin
      ref_frame.perr = 1;
    end
    if (b.hdr == HDR_DATA) begin
      if (ref_open) begin
        for (int m = 0; m < 8; m++) begin
          ref_frame.data.push_back(plain[8*m+:8]);
        end
      end else begin
        ref_strays++;
      end
    end else if (b.hdr != HDR_CTRL) begin
      if (ref_open) ref_close(1);
      else ref_strays++;
    end else if (block_type == BT_START) begin
      start_rec_t s;
      if (ref_open) begin
        ref_close(1);
      end
      s.num   = NUM_W'(ref_num);
      s.lane  = PCS_W'(lane);
      s.phys  = d.phys;
      s.tag   = d.tag;
      s.depth = d.depth;
      s.fault = d.perr;
      exp_starts.push_back(s);
      ref_frame.num  = ref_num;
      ref_frame.data = {};
      ref_frame.perr = d.perr;
      ref_open       = 1;
      ref_num        = (ref_num + 1) % 65536;
    end else if (block_type == BT_IDLE || block_type == BT_OSET) begin
      bad = 0;
      if (block_type == BT_IDLE) begin
        for (int c = 0; c < 8; c++) begin
          if (plain[8+7*c+:7] != 7'h00 && plain[8+7*c+:7] != 7'h06) begin
            bad = 1;
          end
        end
      end
      if (ref_open) ref_close(1);
      else if (bad) ref_strays++;
    end else begin
      int n;
      n = -1;
      for (int t = 0; t < 8; t++) begin
        if (block_type == term_type(t)) begin
          n = t;
        end
      end
      if (n < 0) begin
        if (ref_open) ref_close(1);
        else ref_strays++;
      end else if (ref_open) begin
        for (int m = 0; m < n; m++) begin
          ref_frame.data.push_back(plain[8*(m+1)+:8]);
        end
        ref_close(0);
      end else begin
        ref_strays++;
      end
    end
  endtask

  task automatic ref_word(input stim_t st);
    mrk_word_t   m;
    int unsigned strays_before;
    if (st.word.marker) begin
      m.word = st.word.word;
      for (int i = 0; i < WORD_BLOCKS; i++) begin
        m.perr[i]  = st.word.blk[i].perr;
        m.phys[i]  = st.word.blk[i].phys;
        m.depth[i] = st.word.blk[i].depth;
        m.tag[i]   = st.word.blk[i].tag;
      end
      exp_mrks.push_back(m);
      return;
    end
    strays_before = ref_strays;
    for (int i = 0; i < WORD_BLOCKS; i++) begin
      if (i == 0 && ref_ignore) begin
        continue;
      end
      ref_block(st.word.blk[i].blk, st.plain[i], st.word.blk[i], 4 * st.word.word + i);
    end
    ref_ignore = 0;
    ref_stray_words += int'(ref_strays != strays_before);
  endtask

  // ==========================================================================
  // Output checker
  // ==========================================================================

  int unsigned errors = 0;
  int unsigned frames_ok = 0;
  int unsigned cancels_seen = 0;
  int unsigned errs_seen = 0;
  int unsigned blk_err_count = 0;
  int unsigned mrk_ok = 0;
  int unsigned split_cycles = 0;
  bit          act_open;
  frame_t      act_frame;

  task automatic fail(input string msg);
    $display("ERROR: %0t %s", $time, msg);
    errors++;
    if (errors > 10) begin
      $fatal(1, "too many errors");
    end
  endtask

  task automatic compare_frame(input frame_t a);
    frame_t e;
    if (exp_frames.size() == 0) begin
      fail($sformatf("frame %0d not expected", a.num));
      return;
    end
    e = exp_frames.pop_front();
    if (a.num != e.num || a.err != e.err || a.perr != e.perr || a.cancel != e.cancel) begin
      fail($sformatf(
           "frame %0d: num %0d err %0b perr %0b cancel %0b, expected %0d %0b %0b %0b",
           e.num,
           a.num,
           a.err,
           a.perr,
           a.cancel,
           e.num,
           e.err,
           e.perr,
           e.cancel
           ));
    end
    if (a.data != e.data) begin
      fail($sformatf(
           "frame %0d: %0d bytes, expected %0d, or contents differ",
           e.num,
           a.data.size(),
           e.data.size()
           ));
    end
    frames_ok++;
    cancels_seen += int'(a.cancel);
    errs_seen += int'(a.err);
  endtask

  task automatic check_outputs();
    if (start_valid) begin
      if (exp_starts.size() == 0) begin
        fail("start not expected");
      end else if (start != exp_starts[0]) begin
        fail($sformatf(
             "start %0d: lane %0d, expected num %0d lane %0d",
             start.num,
             start.lane,
             exp_starts[0].num,
             exp_starts[0].lane
             ));
        void'(exp_starts.pop_front());
      end else begin
        void'(exp_starts.pop_front());
      end
    end

    if (mrk_valid) begin
      if (exp_mrks.size() == 0 || mrk != exp_mrks[0]) begin
        fail("marker word differs");
      end
      if (exp_mrks.size() != 0) begin
        void'(exp_mrks.pop_front());
      end
      mrk_ok++;
    end

    blk_err_count += int'(blk_err);
    if (cancel != (out_valid && out.eof && out.eof_cancel)) begin
      fail("cancel pulse");
    end

    if (!out_valid) begin
      return;
    end
    for (int i = 0; i < WORD_BLOCKS; i++) begin
      if (out.eof && int'(out.eof_blk) == i) begin
        if (!act_open) begin
          fail("eof without a frame");
        end
        for (int m = 0; m < int'(out.eof_bytes); m++) begin
          act_frame.data.push_back(out.data[i][8*m+:8]);
        end
        act_frame.err    = out.eof_err;
        act_frame.perr   = out.eof_perr;
        act_frame.cancel = out.eof_cancel;
        compare_frame(act_frame);
        act_open = 0;
        if (out.dv[i]) begin
          fail("dv on the eof block");
        end
      end
      if (out.sof && int'(out.sof_blk) == i) begin
        act_open       = 1;
        act_frame.num  = out.sof_num;
        act_frame.data = {};
        if (out.dv[i]) begin
          fail("dv on the sof block");
        end
      end
      if (out.dv[i]) begin
        if (!act_open) begin
          fail("dv outside a frame");
        end
        for (int m = 0; m < 8; m++) begin
          act_frame.data.push_back(out.data[i][8*m+:8]);
        end
      end
    end
  endtask

  // ==========================================================================
  // Driver
  // ==========================================================================

  bit          traffic_on = 0;
  bit          reset_req = 1;
  bit          pause = 0;
  bit          taken = 0;
  int unsigned cycle = 0;
  int unsigned accepted = 0;
  int unsigned valid_cycles = 0;
  int unsigned reset_cycles = 0;

  always @(negedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog expired");
    end

    if (rst_n) begin
      check_outputs();
      reset_cycles++;
    end else begin
      // the reset takes effect at time 0, when this process may already run
      if ((cycle > 1) && (out_valid || start_valid || mrk_valid || in_ready)) begin
        fail("activity during reset");
      end
      ref_restart();
      act_open     = 0;
      reset_cycles = 0;
    end

    // an offered word stays until it is taken
    rst_n = !reset_req;
    if (!(in_valid && !taken)) begin
      in_valid = traffic_on && !pause && ($urandom_range(0, 99) < VALID_PCT);
    end
    if (stim_q.size() < ROUND_WORDS) begin
      queue_round();
    end
    in_word = stim_q[0].word;
    taken   = in_valid && in_ready && rst_n;
    if (taken) begin
      ref_word(stim_q.pop_front());
      accepted++;
    end else if (in_valid && rst_n && reset_cycles > 1) begin
      split_cycles++;
    end
    valid_cycles += int'(in_valid);
  end

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  task automatic wait_rounds(input int unsigned n);
    int unsigned target;
    target = rounds_sent + n;
    while (rounds_sent < target) begin
      @(negedge clk);
    end
  endtask

  // drain with a frame open, then abort
  task automatic abort_open_frame(input bit by_fault);
    while (!ref_open || in_valid) begin
      @(negedge clk);
      pause = ref_open;
    end
    pause = 1;
    repeat (8) @(negedge clk);
    // the next edge closes the frame, before the monitor runs again
    ref_abort();
    if (by_fault) begin
      fault = 1'b1;
      @(negedge clk);
      fault = 1'b0;
    end else begin
      aligned = 1'b0;
      repeat (3) @(negedge clk);
      aligned = 1'b1;
    end
    pause = 0;
  endtask

  int unsigned seed;
  int unsigned stray_words_lost;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    rst_n            = 1'b0;
    in_valid         = 1'b0;
    in_word          = '0;
    aligned          = 1'b1;
    fault            = 1'b0;
    ref_strays       = 0;
    ref_stray_words  = 0;
    stray_words_lost = 0;
    ref_restart();
    act_open = 0;

    repeat (4) @(negedge clk);
    reset_req  = 0;
    traffic_on = 1;

    wait_rounds(ROUNDS / 2);
    abort_open_frame(1);
    wait_rounds(50);
    abort_open_frame(0);
    wait_rounds(50);

    // reset in mid-traffic, the driver keeps offering its word
    reset_req        = 1;
    stray_words_lost = 4;
    repeat (3) @(negedge clk);
    reset_req = 0;
    wait_rounds(ROUNDS / 2);

    // drain
    traffic_on = 0;
    while (in_valid) begin
      @(negedge clk);
    end
    repeat (10) @(negedge clk);

    if (exp_frames.size() != 0 || exp_starts.size() != 0 || exp_mrks.size() != 0) begin
      fail($sformatf(
           "missing outputs: %0d frames, %0d starts, %0d marker words",
           exp_frames.size(),
           exp_starts.size(),
           exp_mrks.size()
           ));
    end
    if (cancels_seen == 0 || errs_seen == 0 || blk_err_count == 0 || split_cycles == 0) begin
      fail("a case was not reached");
    end
    // one pulse or more for each word with stray blocks, and at most one per block
    if (blk_err_count > ref_strays || blk_err_count < ref_stray_words - stray_words_lost) begin
      fail($sformatf(
           "%0d block errors for %0d stray blocks in %0d words",
           blk_err_count,
           ref_strays,
           ref_stray_words
           ));
    end
    $display("frames %0d (cancelled %0d, errored %0d), marker words %0d, block errors %0d/%0d",
             frames_ok, cancels_seen, errs_seen, mrk_ok, blk_err_count, ref_strays);
    $display("words %0d accepted in %0d valid cycles, %0d split stalls", accepted, valid_cycles,
             split_cycles);
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
