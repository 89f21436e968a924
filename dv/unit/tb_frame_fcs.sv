// ============================================================================
// tb_frame_fcs.sv : unit testbench of the frame check
// ============================================================================

`timescale 1ns / 1ps

module tb_frame_fcs;
  import mtsu_pkg::*;

  import "DPI-C" function int mtsu_model_fcs_byte(
    input int crc,
    input int value
  );
  import "DPI-C" function int mtsu_model_fcs_pass(
    input int crc,
    input int length
  );

  localparam realtime CLK_PERIOD = 1.739ns;
  localparam int WATCHDOG = 400_000;
  localparam int MAX_ERRORS = 20;
  localparam int BEAT_BYTES = AXIS_DATA_W / 8;
  localparam int MAX_FRAME = (1 << LEN_W) - 1;
  localparam int MIN_FRAME = 5;
  localparam int FCS_BYTES = 4;
  localparam int BURST_MAX = 32;
  localparam int SWEEP_MAX = 256;
  localparam int LONG_FRAMES = 40;
  localparam int ERROR_FRAMES = 400;
  localparam int SHORT_RUN = 300;
  localparam int MIXED_RUN = 200;
  localparam int IDLE_RUN = 120;
  localparam int RESET_REPEATS = 3;

  typedef struct packed {
    logic [15:0] frame;
    logic        flag;
  } tag_t;

  typedef enum int {
    EXPECT_PASS,
    EXPECT_FAIL,
    EXPECT_MODEL
  } intent_e;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                   clk;
  logic                   rst_n;
  logic                   beat_valid;
  logic [AXIS_DATA_W-1:0] beat_data;
  logic                   end_valid;
  logic [FCS_BYTES_W-1:0] end_bytes;
  tag_t                   end_tag;
  logic                   done_valid;
  tag_t                   done_tag;
  logic                   done_fail;

  mtsu_frame_fcs #(
      .tag_t(tag_t)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .beat_valid(beat_valid),
      .beat_data (beat_data),
      .end_valid (end_valid),
      .end_bytes (end_bytes),
      .end_tag   (end_tag),
      .done_valid(done_valid),
      .done_tag  (done_tag),
      .done_fail (done_fail)
  );

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = !clk;
  end

  // ==========================================================================
  // Shared state
  // ==========================================================================

  class frame_c;
    byte unsigned data   [];
    tag_t         tag;
    bit           alone;
    intent_e      intent;
  endclass

  typedef struct {
    tag_t    tag;
    intent_e intent;
    int      length;
  } intent_t;

  typedef struct {
    tag_t   tag;
    bit     fail;
    longint due;
    int     length;
    bit     alone;
  } result_t;

  typedef intent_t intent_q_t[$];
  typedef result_t result_q_t[$];

  longint      cycle;
  int          errors;
  int unsigned frame_number;
  string       case_name;

  // frames sent and results due
  intent_q_t   intent_q;
  result_q_t   expect_q;

  // monitor view of the open frame
  int          open_crc;
  int          open_bytes;

  // cover counts
  int          cover_pass;
  int          cover_fail;
  int          cover_alone;
  int          cover_short;
  int          cover_back_to_back;
  int          cover_flushed;
  int          results;
  longint      last_result;
  int          cover_end_bytes    [BEAT_BYTES+1];

  function automatic void fail(input string msg);
    $error("cycle %0d, %s: %s", cycle, case_name, msg);
    errors++;
    if (errors > MAX_ERRORS) begin
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic string tag_text(input tag_t tag);
    return $sformatf("%0d/%0b", tag.frame, tag.flag);
  endfunction

  // ==========================================================================
  // Results against the model
  // ==========================================================================

  function automatic void check_result();
    result_t expected;

    if ($isunknown(done_valid)) begin
      fail("done_valid unknown");
      return;
    end

    // results overdue by more than this cycle
    while (expect_q.size() != 0 && expect_q[0].due < cycle) begin
      expected = expect_q.pop_front();
      fail($sformatf("no result for frame %0d due at cycle %0d", expected.tag.frame, expected.due));
    end

    if (!done_valid) begin
      if (expect_q.size() != 0 && expect_q[0].due == cycle) begin
        expected = expect_q.pop_front();
        fail($sformatf("no result for frame %0d (%0d bytes)", expected.tag.frame, expected.length));
      end
      return;
    end

    if (expect_q.size() == 0) begin
      fail({"result ", tag_text(done_tag), " with no end in flight"});
      return;
    end
    if (expect_q[0].due != cycle) begin
      fail($sformatf("result %s, next due at cycle %0d", tag_text(done_tag), expect_q[0].due));
      return;
    end

    expected = expect_q.pop_front();
    if ($isunknown({done_tag, done_fail})) begin
      fail({"result ", tag_text(expected.tag), " unknown"});
    end else if (done_tag !== expected.tag) begin
      fail({"result ", tag_text(done_tag), ", expected ", tag_text(expected.tag)});
    end else if (done_fail !== expected.fail) begin
      fail($sformatf("frame %0d, %0d bytes: fail %0b", done_tag.frame, expected.length, done_fail));
    end

    // cover the outcome
    results++;
    if (expected.length < MIN_FRAME) begin
      cover_short++;
    end else if (expected.fail) begin
      cover_fail++;
    end else begin
      cover_pass++;
    end
    if (expected.alone) begin
      cover_alone++;
    end
    if (last_result == cycle - 1) begin
      cover_back_to_back++;
    end
    last_result = cycle;
  endfunction

  // ==========================================================================
  // Input monitor
  // ==========================================================================

  function automatic void take_input();
    int      new_bytes;
    intent_t intent;
    result_t expected;
    bit      pass;

    if ($isunknown({beat_valid, end_valid})) begin
      fail("input valid unknown");
      return;
    end

    new_bytes = 0;
    if (beat_valid) begin
      new_bytes = end_valid ? int'(end_bytes) : BEAT_BYTES;
      if (new_bytes < 1 || new_bytes > BEAT_BYTES) begin
        fail($sformatf("stimulus: end with a beat of %0d bytes", new_bytes));
        new_bytes = BEAT_BYTES;
      end
    end else if (end_valid && (end_bytes != 0 || open_bytes == 0 || open_bytes % BEAT_BYTES != 0))
    begin
      fail($sformatf("stimulus: end alone with %0d bytes after %0d", end_bytes, open_bytes));
    end

    for (int j = 0; j < new_bytes; j++) begin
      open_crc = mtsu_model_fcs_byte(open_crc, int'(beat_data[8*j+:8]));
    end
    open_bytes += new_bytes;

    if (!end_valid) begin
      return;
    end

    pass = (mtsu_model_fcs_pass(open_crc, open_bytes) != 0);
    expected.tag    = end_tag;
    expected.fail   = !pass;
    expected.due    = cycle + FCS_LATENCY;
    expected.length = open_bytes;
    expected.alone  = !beat_valid;
    expect_q.push_back(expected);
    if (end_bytes <= BEAT_BYTES) begin
      cover_end_bytes[end_bytes]++;
    end

    // the model must agree with what the stimulus meant to send
    if (intent_q.size() == 0) begin
      fail("stimulus: end without a frame");
    end else begin
      intent = intent_q.pop_front();
      if (intent.length != open_bytes) begin
        fail($sformatf("stimulus: %0d bytes sent, %0d seen", intent.length, open_bytes));
      end else if (intent.tag !== end_tag) begin
        fail({"stimulus: frame ", tag_text(intent.tag), " seen as ", tag_text(end_tag)});
      end else if ((intent.intent == EXPECT_PASS && !pass)
                   || (intent.intent == EXPECT_FAIL && pass)) begin
        fail($sformatf("stimulus: model gives frame %0d pass %0b", end_tag.frame, pass));
      end
    end

    open_crc   = FCS_INIT;
    open_bytes = 0;
  endfunction

  // Reset clears every end in flight and the open frame.
  always @(negedge rst_n) begin
    cover_flushed += expect_q.size();
    expect_q.delete();
    open_crc   = FCS_INIT;
    open_bytes = 0;
  end

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: test hung after %0d cycles", cycle);
    end
    if (rst_n === 1'b0) begin
      if (done_valid !== 1'b0) begin
        fail("done_valid not low in reset");
      end
    end else begin
      check_result();
      take_input();
    end
  end

  // ==========================================================================
  // Frames
  // ==========================================================================

  function automatic int crc_of(input byte unsigned data[], input int length);
    int crc = FCS_INIT;
    for (int i = 0; i < length; i++) begin
      crc = mtsu_model_fcs_byte(crc, int'(data[i]));
    end
    return crc;
  endfunction

  // A correct FCS where the length allows one. A 4-byte frame then holds
  // the FCS of an empty body and fails on its length alone.
  function automatic frame_c new_frame(input int length, input bit with_fcs);
    frame_c frame = new();
    int     fcs;

    frame.data = new[length];
    for (int i = 0; i < length; i++) begin
      frame.data[i] = 8'($urandom);
    end
    frame.intent = (length < MIN_FRAME) ? EXPECT_FAIL : EXPECT_MODEL;

    if (with_fcs && length >= FCS_BYTES) begin
      fcs = ~crc_of(frame.data, length - FCS_BYTES);
      for (int k = 0; k < FCS_BYTES; k++) begin
        frame.data[length-FCS_BYTES+k] = fcs[8*k+:8];
      end
      if (length >= MIN_FRAME) begin
        frame.intent = EXPECT_PASS;
      end
    end

    frame.tag.frame = 16'(frame_number);
    frame.tag.flag  = 1'($urandom);
    frame_number++;
    return frame;
  endfunction

  // Inverts the first and last bit of a burst and random bits between them,
  // counting bits in the order of the CRC, low bit of byte 0 first.
  function automatic void add_burst(input frame_c frame, input int burst, input bit in_fcs);
    int bits = 8 * frame.data.size();
    int first;

    if (in_fcs) begin
      first = bits - 8 * FCS_BYTES + $urandom_range(8 * FCS_BYTES - burst, 0);
    end else begin
      first = $urandom_range(bits - burst, 0);
    end
    for (int b = 0; b < burst; b++) begin
      if (b == 0 || b == burst - 1 || $urandom_range(1, 0) == 1) begin
        frame.data[(first+b)/8] ^= 8'(1 << ((first + b) % 8));
      end
    end
    frame.intent = EXPECT_FAIL;
  endfunction

  // An FCS replaced by another value, which the model judges.
  function automatic void corrupt_fcs(input frame_c frame);
    int length = frame.data.size();
    for (int k = 0; k < FCS_BYTES && k < length; k++) begin
      frame.data[length-1-k] = 8'($urandom);
    end
    frame.intent = (length < MIN_FRAME) ? EXPECT_FAIL : EXPECT_MODEL;
  endfunction

  // ==========================================================================
  // Driver
  // ==========================================================================

  function automatic logic [AXIS_DATA_W-1:0] random_beat();
    logic [AXIS_DATA_W-1:0] beat;
    for (int w = 0; w < AXIS_DATA_W / 32; w++) begin
      beat[32*w+:32] = $urandom;
    end
    return beat;
  endfunction

  // Every input not in use carries random values.
  function automatic void set_idle();
    beat_valid = 1'b0;
    beat_data  = random_beat();
    end_valid  = 1'b0;
    end_bytes  = FCS_BYTES_W'($urandom);
    end_tag    = tag_t'($urandom);
  endfunction

  task automatic idle(input int cycles);
    repeat (cycles) begin
      set_idle();
      @(negedge clk);
    end
  endtask

  function automatic int random_gap(input int gap_percent);
    int gap = 0;
    while (gap < 8) begin
      if ($urandom_range(99, 0) >= gap_percent) begin
        break;
      end
      gap++;
    end
    return gap;
  endfunction

  function automatic void push_intent(input frame_c frame);
    intent_t intent;
    intent.tag    = frame.tag;
    intent.intent = frame.intent;
    intent.length = frame.data.size();
    intent_q.push_back(intent);
  endfunction

  // Beats start at the current falling edge. With gap_percent, idle cycles
  // are placed between beats and before an end that comes alone.
  task automatic send(input frame_c frame, input int gap_percent);
    int length = frame.data.size();
    int beats = (length + BEAT_BYTES - 1) / BEAT_BYTES;
    int in_beat;
    bit last;

    if (frame.alone && length % BEAT_BYTES != 0) begin
      $fatal(1, "stimulus: end alone after a partial beat");
    end

    for (int b = 0; b < beats; b++) begin
      if (b != 0) begin
        idle(random_gap(gap_percent));
      end
      in_beat    = (length - BEAT_BYTES * b < BEAT_BYTES) ? length - BEAT_BYTES * b : BEAT_BYTES;
      last       = (b == beats - 1) && !frame.alone;
      beat_valid = 1'b1;
      beat_data  = random_beat();
      for (int j = 0; j < in_beat; j++) begin
        beat_data[8*j+:8] = frame.data[BEAT_BYTES*b+j];
      end
      end_valid = last;
      end_bytes = last ? FCS_BYTES_W'(in_beat) : FCS_BYTES_W'($urandom);
      end_tag   = last ? frame.tag : tag_t'($urandom);
      if (last && rst_n) begin
        push_intent(frame);
      end
      @(negedge clk);
    end

    if (frame.alone) begin
      idle(random_gap(gap_percent));
      beat_valid = 1'b0;
      beat_data  = random_beat();
      end_valid  = 1'b1;
      end_bytes  = '0;
      end_tag    = frame.tag;
      if (rst_n) begin
        push_intent(frame);
      end
      @(negedge clk);
    end
  endtask

  // Full beats of a frame that never ends, for a reset to cut.
  task automatic send_open(input int beats);
    repeat (beats) begin
      beat_valid = 1'b1;
      beat_data  = random_beat();
      end_valid  = 1'b0;
      end_bytes  = FCS_BYTES_W'($urandom);
      end_tag    = tag_t'($urandom);
      @(negedge clk);
    end
  endtask

  // Beats and ends come at random during reset, and none may count.
  task automatic hold_reset(input int cycles);
    rst_n = 1'b0;
    intent_q.delete();
    repeat (cycles) begin
      beat_valid = 1'($urandom);
      beat_data  = random_beat();
      end_valid  = 1'($urandom);
      end_bytes  = beat_valid ? FCS_BYTES_W'($urandom_range(BEAT_BYTES, 1)) : '0;
      end_tag    = tag_t'($urandom);
      @(negedge clk);
    end
  endtask

  task automatic drain();
    idle(FCS_LATENCY + 2);
    if (expect_q.size() != 0 || intent_q.size() != 0) begin
      fail($sformatf("%0d results missing, %0d ends not seen", expect_q.size(), intent_q.size()));
      expect_q.delete();
      intent_q.delete();
    end
  endtask

  // ==========================================================================
  // Cases
  // ==========================================================================

  // Each length passing and failing, with ends alone at multiples of a beat
  task automatic run_lengths();
    frame_c frame;
    case_name = "lengths";
    for (int length = 1; length <= SWEEP_MAX; length++) begin
      for (int alone = 0; alone < 2; alone++) begin
        if (alone == 1 && length % BEAT_BYTES != 0) begin
          continue;
        end

        frame       = new_frame(length, 1'b1);
        frame.alone = alone[0];
        send(frame, (length % 3 == 0) ? 25 : 0);

        frame = new_frame(length, 1'b1);
        if (length >= MIN_FRAME) begin
          add_burst(frame, 1, 1'($urandom));
        end
        frame.alone = alone[0];
        send(frame, (length % 3 == 0) ? 25 : 0);
      end
    end
    drain();
  endtask

  // Lengths up to the largest frame, correct and wrong FCS
  task automatic run_long();
    frame_c frame;
    int     length;
    case_name = "long";
    for (int n = 0; n < LONG_FRAMES; n++) begin
      case (n)
        0:       length = MAX_FRAME;
        1:       length = MAX_FRAME - MAX_FRAME % BEAT_BYTES;
        2:       length = MAX_FRAME - 1;
        3:       length = MAX_FRAME - MAX_FRAME % BEAT_BYTES;
        default: length = $urandom_range(MAX_FRAME, 1);
      endcase
      frame = new_frame(length, 1'b1);
      if (n >= 2 && n % 2 == 0) begin
        corrupt_fcs(frame);
      end
      frame.alone = (length % BEAT_BYTES == 0) && (n == 1 || $urandom_range(1, 0) == 1);
      send(frame, (n % 3 == 0) ? 10 : 0);
    end
    drain();
  endtask

  // Single bit and burst errors, a third of them inside the FCS
  task automatic run_errors();
    frame_c frame;
    int     length;
    int     burst;
    case_name = "errors";
    for (int n = 0; n < ERROR_FRAMES; n++) begin
      length = (n % 8 == 7) ? $urandom_range(2000, MIN_FRAME) : $urandom_range(300, MIN_FRAME);
      burst  = (n % 2 == 0) ? 1 : $urandom_range(BURST_MAX, 2);
      frame  = new_frame(length, 1'b1);
      add_burst(frame, burst, (n % 3 == 0));
      frame.alone = (length % BEAT_BYTES == 0) && $urandom_range(1, 0) == 1;
      send(frame, (n % 4 == 0) ? 20 : 0);
    end
    drain();
  endtask

  // Back-to-back one-beat frames, ends alone with no gap, idle cycles
  task automatic run_back_to_back();
    frame_c frame;
    int     length;

    case_name = "one-beat frames";
    for (int n = 0; n < SHORT_RUN; n++) begin
      length = $urandom_range(BEAT_BYTES, 1);
      frame  = new_frame(length, (n % 5 != 4));
      send(frame, 0);
    end
    drain();

    case_name = "ends alone";
    for (int n = 0; n < MIXED_RUN; n++) begin
      if ($urandom_range(1, 0) == 1) begin
        frame       = new_frame(BEAT_BYTES * $urandom_range(3, 1), 1'b1);
        frame.alone = 1'b1;
      end else begin
        frame = new_frame($urandom_range(BEAT_BYTES, 1), 1'b1);
      end
      if ($urandom_range(3, 0) == 0) begin
        corrupt_fcs(frame);
      end
      send(frame, 0);
    end
    drain();

    case_name = "idle cycles";
    for (int n = 0; n < IDLE_RUN; n++) begin
      length      = $urandom_range(600, 1);
      frame       = new_frame(length, $urandom_range(1, 0) == 1);
      frame.alone = (length % BEAT_BYTES == 0) && $urandom_range(1, 0) == 1;
      send(frame, 40);
      idle(random_gap(30));
    end
    drain();
  endtask

  // Reset with ends at every stage of the pipeline and a frame open, then
  // a frame whose first beat comes in the first cycle after the release
  // or a little later.
  task automatic run_reset();
    frame_c frame;
    case_name = "reset";
    for (int repeat_index = 0; repeat_index < RESET_REPEATS; repeat_index++) begin
      for (int stage = 0; stage <= FCS_LATENCY + 1; stage++) begin
        for (int n = 0; n < 3; n++) begin
          frame = new_frame($urandom_range(BEAT_BYTES, MIN_FRAME), 1'b1);
          send(frame, 0);
        end
        send_open(stage);

        // one assertion in three lands between edges
        if (repeat_index == 1) begin
          set_idle();
          @(posedge clk);
          #(CLK_PERIOD / 4);
          rst_n = 1'b0;
          intent_q.delete();
          @(negedge clk);
        end
        hold_reset($urandom_range(4, 1));
        rst_n = 1'b1;
        if (repeat_index == 2) begin
          idle($urandom_range(2, 1));
        end

        // A 4-byte frame holds a correct FCS, so it fails only if the count
        // of the cut frame was cleared.
        if (stage % 3 == 1) begin
          frame = new_frame(FCS_BYTES, 1'b1);
        end else begin
          frame = new_frame($urandom_range(3 * BEAT_BYTES, MIN_FRAME), 1'b1);
          frame.alone = (frame.data.size() % BEAT_BYTES == 0);
        end
        send(frame, 0);
        frame = new_frame($urandom_range(3 * BEAT_BYTES, MIN_FRAME), 1'b1);
        send(frame, 0);
        drain();
      end
    end
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  // The model is checked against the published CRC-32 of "123456789".
  task automatic check_model();
    string text = "123456789";
    int    crc = FCS_INIT;
    for (int i = 0; i < text.len(); i++) begin
      crc = mtsu_model_fcs_byte(crc, int'(text[i]));
    end
    if (~crc != 32'hcbf43926) begin
      fail($sformatf("model CRC-32 of the check string %h", ~crc));
    end
  endtask

  function automatic void report_cover();
    int end_bytes_seen = 0;
    for (int b = 0; b <= BEAT_BYTES; b++) begin
      if (cover_end_bytes[b] != 0) begin
        end_bytes_seen++;
      end
    end
    $display("cover pass: %0d", cover_pass);
    $display("cover fail: %0d", cover_fail);
    $display("cover end alone: %0d", cover_alone);
    $display("cover short frame: %0d", cover_short);
    $display("cover results in consecutive cycles: %0d", cover_back_to_back);
    $display("cover ends cleared by reset: %0d", cover_flushed);
    $display("cover end_bytes values: %0d of %0d", end_bytes_seen, BEAT_BYTES + 1);
    if (cover_pass == 0 || cover_fail == 0 || cover_alone == 0 || cover_short == 0
        || cover_back_to_back == 0 || cover_flushed == 0 || end_bytes_seen != BEAT_BYTES + 1)
    begin
      fail("cover point not reached");
    end
  endfunction

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    cycle              = 0;
    errors             = 0;
    frame_number       = 0;
    results            = 0;
    last_result        = -2;
    case_name          = "model";
    open_crc           = FCS_INIT;
    open_bytes         = 0;
    cover_pass         = 0;
    cover_fail         = 0;
    cover_alone        = 0;
    cover_short        = 0;
    cover_back_to_back = 0;
    cover_flushed      = 0;
    for (int b = 0; b <= BEAT_BYTES; b++) begin
      cover_end_bytes[b] = 0;
    end
    check_model();

    case_name = "initial reset";
    rst_n     = 1'b0;
    idle(1);
    hold_reset(4);
    rst_n = 1'b1;

    run_lengths();
    run_long();
    run_errors();
    run_back_to_back();
    run_reset();

    case_name = "end";
    report_cover();
    $display("%0d results checked in %0d cycles", results, cycle);
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
