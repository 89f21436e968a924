// ============================================================================
// tb_lane_rx_fec.sv : lane front end in RS-FEC mode
// ============================================================================

`timescale 1ns / 1fs

module tb_lane_rx_fec;
  import mtsu_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam real CORE_PERIOD = 1.0 / 0.575;
  localparam real LANE_NOMINAL = 64.0 / 25.78125;
  localparam int WATCHDOG = 3_000_000;
  localparam int CYCLES = 1 << CYCLE_W;
  localparam int LANE_BITS = CW_BITS / FEC_LANES;
  localparam int GROUP_BITS = 5 * SER_W;
  localparam int HIST_WORDS = 1 << 16;
  localparam int DECOY_AT = 20;
  localparam int FAKE_AT = 58;
  localparam int LOSS_WORDS = 5200;
  localparam int SETTLE_WORDS = 60;
  localparam int OFFSET_RUNS = 2 * SER_W;
  localparam int RESET_WORDS = 8;
  localparam int RELEASE_WORDS = 2 * SLOTS;

  // ==========================================================================
  // Random numbers
  // ==========================================================================

  // xorshift64*, so both simulators see the same stimulus for one seed
  longint unsigned rng_q;

  longint unsigned pool_q;
  int              pool_left = 0;

  function automatic logic rand_bit();
    if (pool_left == 0) begin
      pool_q    = rand64();
      pool_left = 64;
    end
    pool_left--;
    pool_q >>= 1;
    return pool_q[63] ^ pool_q[0];
  endfunction

  // ==========================================================================
  // Clocks and resets
  // ==========================================================================

  logic clk = 1'b0;
  logic lane_clk = 1'b0;
  logic rst_n = 1'b1;
  logic lane_rst_n = 1'b1;
  real  lane_period;
  real  ppm;
  real  lane_phase;
  int   seed;
  int   interval;

  initial begin
    int ppm_arg;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("interval=%d", interval)) begin
      interval = 64;
    end
    rng_q = 64'h51ed_270b_6a3f_9c41 ^ longint'(seed) * 64'h0000_0001_0000_01b3;
    void'(rand64());
    if ($value$plusargs("ppm=%d", ppm_arg)) begin
      ppm = real'(ppm_arg);
    end else begin
      ppm = (real'(rand_below(20001)) - 10000.0) / 100.0;
    end
    lane_period = LANE_NOMINAL * (1.0 + ppm * 1.0e-6);
    lane_phase  = lane_period * real'(rand_below(1000)) / 1000.0;
    $display("seed %0d, lane clock %0.2f ppm, phase %0.4f ns, interval %0d", seed, ppm, lane_phase,
             interval);
  end

  initial begin
    #(CORE_PERIOD / 2.0);
    forever #(CORE_PERIOD / 2.0) clk = !clk;
  end

  initial begin
    #(0.01);
    #(lane_phase);
    forever #(lane_period / 2.0) lane_clk = !lane_clk;
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                                    lane_valid = 1'b0;
  logic      [    SER_W-1:0]               lane_data = '0;
  logic      [  CYCLE_W-1:0]               lane_gray;
  lane_cfg_t                               lane_cfg = LANE_CFG_DEFAULT;
  logic                                    fec_mode = 1'b0;
  logic                                    restart = 1'b0;
  logic      [FEC_LANES-1:0][MARKER_W-1:0] fec_marker;
  logic                                    fec_restart = 1'b0;
  logic                                    fec_mode_seen;
  logic                                    blk_valid;
  lane_blk_t                               blk;
  logic      [    SLOTS-1:0]               blk_lock;
  logic      [    SLOTS-1:0][  HCNT_W-1:0] hdr_err;

  mtsu_lane_rx #(
    .CFG(CFG_DEFAULT)
  ) dut (
    .lane_clk     (lane_clk),
    .lane_rst_n   (lane_rst_n),
    .lane_valid   (lane_valid),
    .lane_data    (lane_data),
    .lane_gray    (lane_gray),
    .clk          (clk),
    .rst_n        (rst_n),
    .lane_cfg     (lane_cfg),
    .fec_mode     (fec_mode),
    .restart      (restart),
    .fec_marker   (fec_marker),
    .fec_restart  (fec_restart),
    .fec_mode_seen(fec_mode_seen),
    .blk_valid    (blk_valid),
    .blk          (blk),
    .blk_lock     (blk_lock),
    .hdr_err      (hdr_err)
  );

  // ==========================================================================
  // Failure and counters
  // ==========================================================================

  `include "tb_lane_rx_common.svh"

  // ==========================================================================
  // FEC lane generator
  // ==========================================================================

  // Lane bit q of a codeword on FEC lane x. A marker codeword starts with
  // the markers of PCS lanes x, x + 4, ..., x + 16 without sync headers.
  logic   [MARKER_W-1:0] table_m           [ PCS_LANES];
  int                    fec_lane;
  int                    cw_per_marker;
  longint                gen_n = 0;
  int                    gen_q = 0;
  int                    gen_cw = 0;
  int                    gen_insert = 0;
  int                    decoy_entry = 0;
  bit                    decoy_fake = 1'b0;
  logic   [   SER_W-1:0] fake;
  logic   [   SER_W-1:0] group             [         5];
  longint                marker_starts     [         $];
  logic   [   SER_W-1:0] hist              [HIST_WORDS];

  function automatic void hist_put(input longint n, input logic b);
    hist[int'((n/SER_W)%HIST_WORDS)][int'(n%SER_W)] = b;
  endfunction

  function automatic logic hist_bit(input longint n);
    return hist[int'((n/SER_W)%HIST_WORDS)][int'(n%SER_W)];
  endfunction

  function automatic logic [SER_W-1:0] marker_bits(input int k);
    logic [SER_W-1:0] m;
    m[23:0]  = table_m[k];
    m[31:24] = 8'(rand64());
    m[55:32] = ~table_m[k];
    m[63:56] = 8'(rand64());
    return m;
  endfunction

  function automatic logic gen_bit();
    logic b;
    bit   marker_cw;
    if (gen_insert > 0) begin
      gen_insert--;
      b = rand_bit();
    end else begin
      marker_cw = (gen_cw % cw_per_marker) == 0;
      if (marker_cw && gen_q == 0) begin
        marker_starts.push_back(gen_n);
        for (int i = 0; i < 5; i++) begin
          group[i] = marker_bits(fec_lane + FEC_LANES * i);
        end
      end
      if (marker_cw && gen_q < GROUP_BITS) begin
        b = group[gen_q/SER_W][gen_q%SER_W];
      end else if (((gen_cw + 1) % cw_per_marker) == 0 && decoy_fake &&
                   gen_q >= LANE_BITS - FAKE_AT && gen_q < LANE_BITS - FAKE_AT + 56) begin
        // a marker of entry 4 to 7, equal to entries 0 to 3 but for M2
        b = fake[gen_q-(LANE_BITS-FAKE_AT)];
      end else if (((gen_cw + 1) % cw_per_marker) == 0 && !decoy_fake &&
                   gen_q >= LANE_BITS - DECOY_AT && gen_q < LANE_BITS - DECOY_AT + 16) begin
        // M0 and M1 of an entry shortly ahead of the marker, often in its word
        b = table_m[decoy_entry][gen_q-(LANE_BITS-DECOY_AT)];
      end else begin
        b = rand_bit();
      end
      gen_q++;
      if (gen_q == LANE_BITS) begin
        gen_q = 0;
        gen_cw++;
        decoy_entry = rand_below(FEC_LANES);
        decoy_fake  = rand_below(2) != 0;
        fake        = marker_bits(decoy_entry + FEC_LANES);
      end
    end
    hist_put(gen_n, b);
    gen_n++;
    return b;
  endfunction

  // stream bits from the next bit to the next marker start
  function automatic longint bits_to_marker();
    longint cw_left;
    cw_left = (cw_per_marker - (gen_cw % cw_per_marker)) % cw_per_marker;
    if (cw_left == 0 && gen_q > 0) begin
      cw_left = cw_per_marker;
    end
    return longint'(gen_insert) + cw_left * LANE_BITS - longint'(gen_q);
  endfunction

  // ==========================================================================
  // Lane driver and word labels
  // ==========================================================================

  logic drive_valid = 1'b0;
  logic drove_valid = 1'b0;
  longint drove_base = -1;
  longint word_base[CYCLES];

  initial begin
    logic [SER_W-1:0] word;
    int               count;
    for (int c = 0; c < CYCLES; c++) begin
      word_base[c] = -1;
    end
    forever begin
      @(posedge lane_clk);
      #(0.05);
      count = gray_to_int(lane_gray);

      // label the word captured at this edge
      word_base[count] = (drove_valid && lane_rst_n) ? drove_base : -1;

      drove_valid = drive_valid;
      if (drive_valid) begin
        drove_base = gen_n;
        for (int j = 0; j < SER_W; j++) begin
          word[j] = gen_bit();
        end
      end else begin
        drove_base = -1;
        word       = rand64();
      end
      lane_data  = word;
      lane_valid = drive_valid;
    end
  end

  // ==========================================================================
  // Chunk checker
  // ==========================================================================

  typedef enum int {
    EXP_NONE,
    EXP_LOCK,
    EXP_RUN,
    EXP_GAP
  } exp_e;

  exp_e   exp_state = EXP_NONE;
  longint exp_from;
  longint exp_next;
  longint exp_skip_before = 0;
  longint lock_count = 0;
  int     exp_lock_ofs = 0;
  longint exp_lock_bit = 0;
  longint chunk_count = 0;
  bit     offset_seen          [SER_W];
  int     offsets_covered = 0;

  function automatic longint first_marker_from(input longint n);
    foreach (marker_starts[i]) begin
      if (marker_starts[i] >= n) begin
        return marker_starts[i];
      end
    end
    return -1;
  endfunction

  task automatic check_chunk(input lane_blk_t b);
    int     c;
    longint n;
    longint expected;
    int     last_word;

    c = int'(b.tag.cycle);
    if (word_base[c] < 0) begin
      fail($sformatf("chunk tagged with invalid word %0d", c));
    end
    n = word_base[c] + longint'(b.tag.bit_ofs);
    last_word = (int'(b.tag.bit_ofs) + BLOCK_W - 1) / SER_W;
    for (int w = 1; w <= last_word; w++) begin
      if (word_base[(c+w)%CYCLES] != word_base[c] + longint'(w * SER_W)) begin
        fail($sformatf("chunk at word %0d bit %0d spans a broken word", c, b.tag.bit_ofs));
      end
    end
    if (b.slot != '0) begin
      fail($sformatf("chunk on slot %0d", b.slot));
    end
    for (int i = 0; i < BLOCK_W; i++) begin
      if (b.blk[i] !== hist_bit(n + i)) begin
        fail($sformatf("chunk at stream bit %0d differs from the sent bits at bit %0d", n, i));
      end
    end

    case (exp_state)
      EXP_NONE: begin
        fail($sformatf("unexpected chunk at stream bit %0d", n));
      end
      EXP_LOCK: begin
        expected = first_marker_from(exp_from);

        // markers that start before exp_skip_before may be passed over
        while (n != expected && expected >= 0 && expected < exp_skip_before) begin
          expected = first_marker_from(expected + 1);
        end
        if (n != expected) begin
          fail($sformatf("lock at stream bit %0d, expected the marker at %0d", n, expected));
        end
        lock_count++;
        exp_lock_ofs = int'(b.tag.bit_ofs);
        exp_lock_bit = n;
        if (!offset_seen[b.tag.bit_ofs]) begin
          offset_seen[b.tag.bit_ofs] = 1'b1;
          offsets_covered++;
        end
        exp_state = EXP_RUN;
      end
      EXP_GAP: begin
        // chunks of a core reset are lost, and the cut stays in place
        if (n < exp_next || (n - exp_next) % BLOCK_W != 0) begin
          fail($sformatf("chunk at stream bit %0d after a core reset, cut at %0d", n, exp_next));
        end
        exp_state = EXP_RUN;
      end
      default: begin
        if (n != exp_next) begin
          fail($sformatf("chunk at stream bit %0d, expected %0d", n, exp_next));
        end
      end
    endcase
    exp_next = n + BLOCK_W;
    chunk_count++;
  endtask

  always @(posedge clk) begin
    if (rst_n && lane_rst_n && blk_valid) begin
      check_chunk(blk);
    end else if (blk_valid && core_cycles > 1) begin
      fail("chunk delivered during reset");
    end
  end

  // no PCS status in RS-FEC mode
  always @(posedge clk) begin
    if (fec_mode && rst_n && (hdr_err != '0)) begin
      fail("header error count in RS-FEC mode");
    end
    if (fec_mode && (blk_lock[SLOTS-1:1] != '0)) begin
      fail($sformatf("PCS slot lock %b in RS-FEC mode", blk_lock));
    end
  end

  // ==========================================================================
  // Test steps
  // ==========================================================================

  // wait until the stream is well inside a marker interval
  task automatic mid_interval();
    while (bits_to_marker() < longint'(cw_per_marker) * LANE_BITS / 2 ||
           bits_to_marker() > longint'(cw_per_marker) * LANE_BITS * 3 / 4) begin
      lane_cycles_wait(1);
    end
  endtask

  task automatic expect_lock(input string step);
    int t;
    t = 0;
    while (exp_state != EXP_RUN) begin
      core_cycles_wait(1);
      t++;
      if (t > cw_per_marker * LANE_BITS / 8 + 4000) begin
        fail($sformatf("%s: no lock within a marker interval", step));
      end
    end
    if (!blk_lock[0]) begin
      core_cycles_wait(8);
      if (!blk_lock[0]) begin
        fail($sformatf("%s: chunks without blk_lock", step));
      end
    end
    $display("%0t %s: locked at the marker of stream bit %0d, word bit %0d", $realtime, step,
             exp_lock_bit, exp_lock_ofs);
  endtask

  // Chunks already past the restart point still arrive in order, so the
  // checker keeps expecting them until the lock has surely dropped.
  task automatic expect_unlock(input string step);
    core_cycles_wait(40);
    exp_state = EXP_NONE;
    if (blk_lock != '0) begin
      fail($sformatf("%s: lock %b kept", step, blk_lock));
    end
  endtask

  task automatic pulse_restart();
    @(posedge clk);
    #(0.1);
    fec_restart = 1'b1;
    @(posedge clk);
    #(0.1);
    fec_restart = 1'b0;
  endtask

  // Put the next marker at bit offset target of its lane word, restart the
  // search, and expect lock there.
  task automatic restart_at(input int target, input string step);
    longint ahead;
    mid_interval();
    ahead = bits_to_marker() - longint'(gen_insert);
    gen_insert = int'((longint'(target) - ahead % SER_W + 2 * SER_W) % SER_W) +
      rand_below(3) * SER_W;
    lane_cycles_wait(4);
    pulse_restart();
    expect_unlock(step);
    exp_from  = gen_n;
    exp_state = EXP_LOCK;
    expect_lock(step);
  endtask

  // Release a lane reset with the next marker at bit target of lane word
  // word, where word 0 is captured by the edge that releases the synchronized
  // reset. With idle set, lane_valid is low before the reset and rises with
  // its release.
  task automatic lane_reset_at(input bit idle, input int word, input int target);
    string  step;
    longint place;
    longint marker;

    step = $sformatf("%s lane reset, marker at word %0d bit %0d", idle ? "idle" : "mid-traffic",
                     word, target);

    // marker phase
    place = longint'(word * SER_W + target);
    mid_interval();
    gen_insert += int'(((place - bits_to_marker()) % SER_W + SER_W) % SER_W);

    // reset after the lane went idle, or in mid-traffic
    if (idle) begin
      while (bits_to_marker() != place) begin
        lane_cycles_wait(1);
      end
      drive_valid = 1'b0;
      lane_cycles_wait(SETTLE_WORDS);
      exp_state = EXP_NONE;
      if (blk_lock != '0) begin
        fail($sformatf("%s: lock kept with lane_valid low", step));
      end
      lane_rst_n = 1'b0;
      lane_cycles_wait(RESET_WORDS);
    end else begin
      while (bits_to_marker() != place + RESET_WORDS * SER_W) begin
        lane_cycles_wait(1);
      end
      lane_rst_n = 1'b0;
      exp_state  = EXP_NONE;
      while (bits_to_marker() != place) begin
        lane_cycles_wait(1);
      end
    end
    if (blk_lock != '0) begin
      fail($sformatf("%s: lock kept in lane reset", step));
    end

    // The lane is in PCS mode until the core resends the mode, which is
    // applied at the end of the first or second window. The search of a
    // word also needs the next one, so a marker in the first four words is
    // passed over and one from word nine on is found.
    marker = gen_n + place;
    if (word < SLOTS - 1) begin
      exp_from        = marker + 1;
      exp_skip_before = 0;
    end else if (word < RELEASE_WORDS - 1) begin
      exp_from        = marker;
      exp_skip_before = marker + 1;
    end else begin
      exp_from        = marker;
      exp_skip_before = 0;
    end

    // release
    lane_rst_n  = 1'b1;
    drive_valid = 1'b1;
    exp_state   = EXP_LOCK;
    expect_lock(step);
    exp_skip_before = 0;
    if (first_marker_from(marker) != marker) begin
      fail($sformatf("%s: no marker sent at stream bit %0d", step, marker));
    end
    if (word_base[word] != marker - longint'(target)) begin
      fail($sformatf("%s: the marker is not in lane word %0d", step, word));
    end
    if (exp_lock_bit != marker) begin
      $display("%0t %s: passed over the marker at stream bit %0d", $realtime, step, marker);
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  int order[SER_W];

  initial begin
    cw_per_marker = interval / FEC_LANES;
    fec_lane      = 0;
    foreach (offset_seen[i]) begin
      offset_seen[i] = 1'b0;
    end
    #(0.001);

    // entries 4 to 7 share M0 and M1 with entries 0 to 3, so every marker
    // group holds a false prefix hit
    for (int k = 0; k < PCS_LANES; k++) begin
      table_m[k] = MARKER_W'(rand64());
    end
    for (int e = 0; e < FEC_LANES; e++) begin
      table_m[e][15:0] = {e[1:0], table_m[e][13:0]};
      table_m[e+FEC_LANES][15:0] = table_m[e][15:0];
      table_m[e+FEC_LANES][23:16] = ~table_m[e][23:16];
      fec_marker[e] = table_m[e];
    end
    fec_lane   = rand_below(FEC_LANES);

    // both resets with an edge, released at random points
    cycle_resets(0.0);
    drive_valid = 1'b1;

    // ------------------------------------------------------------------------
    // PCS mode sees no blocks in the FEC stream, then RS-FEC mode locks
    // ------------------------------------------------------------------------

    lane_cycles_wait(3000);
    if (blk_lock != '0) begin
      fail($sformatf("PCS mode locked on the FEC stream (%b)", blk_lock));
    end
    mid_interval();
    exp_from  = gen_n;
    exp_state = EXP_LOCK;
    change_mode(1'b1);
    expect_lock("mode change to RS-FEC");
    lane_cycles_wait(4 * cw_per_marker * LANE_BITS / SER_W);

    // ------------------------------------------------------------------------
    // Restart at every bit offset of the lane word
    // ------------------------------------------------------------------------

    for (int p = 0; p < SER_W; p++) begin
      order[p] = p;
    end
    order.shuffle();
    for (int i = 0; i < OFFSET_RUNS; i++) begin
      restart_at(i < SER_W ? order[i] : rand_below(SER_W), $sformatf("restart %0d", i));
      lane_cycles_wait(rand_below(200));
    end
    if (offsets_covered != SER_W) begin
      fail($sformatf("locks at %0d of %0d bit offsets", offsets_covered, SER_W));
    end

    // ------------------------------------------------------------------------
    // Signal loss for 1,000 PCS blocks, returning a few bits out of phase
    // ------------------------------------------------------------------------

    for (int i = 0; i < 4; i++) begin
      mid_interval();
      drive_valid = 1'b0;
      lane_cycles_wait(SETTLE_WORDS);
      exp_state = EXP_NONE;
      if (blk_lock != '0) begin
        fail("lock kept with lane_valid low");
      end
      lane_cycles_wait(LOSS_WORDS);
      gen_insert  = 1 + rand_below(7);
      exp_from    = gen_n;
      exp_state   = EXP_LOCK;
      drive_valid = 1'b1;
      expect_lock($sformatf("lane_valid return %0d", i));
    end

    // ------------------------------------------------------------------------
    // Mode change to PCS and back
    // ------------------------------------------------------------------------

    mid_interval();
    change_mode(1'b0);
    exp_state = EXP_NONE;
    expect_unlock("mode change to PCS");
    lane_cycles_wait(2 * cw_per_marker * LANE_BITS / SER_W);
    if (blk_lock != '0) begin
      fail("PCS mode locked on the FEC stream");
    end
    mid_interval();
    exp_from  = gen_n;
    exp_state = EXP_LOCK;
    change_mode(1'b1);
    expect_lock("mode change back to RS-FEC");

    // ------------------------------------------------------------------------
    // Restart pulses back to back, and a lane reset
    // ------------------------------------------------------------------------

    mid_interval();
    fec_restart = 1'b1;
    core_cycles_wait(2);
    fec_restart = 1'b0;
    expect_unlock("two restart pulses");
    exp_from  = gen_n;
    exp_state = EXP_LOCK;
    expect_lock("two restart pulses");

    mid_interval();
    lane_rst_n = 1'b0;
    exp_state  = EXP_NONE;
    lane_cycles_wait(5);
    if (blk_lock != '0) begin
      fail("lock kept in lane reset");
    end
    lane_rst_n = 1'b1;
    exp_from   = gen_n;
    exp_state  = EXP_LOCK;
    expect_lock("lane reset");
    lane_cycles_wait(3 * cw_per_marker * LANE_BITS / SER_W);

    // a core reset with the mode kept leaves the lane locked
    @(posedge clk);
    #(0.1);
    rst_n     = 1'b0;
    exp_state = EXP_GAP;
    core_cycles_wait(10 + rand_below(40));
    if (blk_lock != '0) begin
      fail("core status not cleared in core reset");
    end
    rst_n = 1'b1;
    @(posedge clk);
    if (blk_valid) begin
      fail("chunk valid in the first cycle after core reset");
    end
    core_cycles_wait(60);
    if (blk_lock != SLOTS'(1) || exp_state != EXP_RUN) begin
      fail($sformatf("core reset: lock %b, chunks resumed %0d", blk_lock, exp_state == EXP_RUN));
    end
    lane_cycles_wait(2 * cw_per_marker * LANE_BITS / SER_W);

    // ------------------------------------------------------------------------
    // Lane resets with the marker in each of the first words
    // ------------------------------------------------------------------------

    for (int idle = 0; idle < 2; idle++) begin
      for (int w = 0; w < RELEASE_WORDS; w++) begin
        lane_reset_at(idle != 0, w, (w % 2 == 0) ? 0 : SER_W - 1);
        lane_reset_at(idle != 0, w, rand_below(SER_W));
      end
    end

    port_restarts();

    $display("%0d locks, %0d chunks checked, %0d bit offsets, %0d markers sent", lock_count,
             chunk_count, offsets_covered, marker_starts.size());
    $display("TEST PASSED");
    $finish;
  end

  // ==========================================================================
  // Port restarts
  // ==========================================================================

  localparam int SEEN_LIMIT = 40;

  // the applied mode returns to the core within two handshakes
  int seen_wait = 0;

  always @(posedge clk) begin
    if (!rst_n || !lane_rst_n || fec_mode_seen == fec_mode) begin
      seen_wait = 0;
    end else begin
      seen_wait++;
      if (seen_wait > SEEN_LIMIT) begin
        fail($sformatf("fec_mode_seen %b differs from fec_mode", fec_mode_seen));
      end
    end
  end

  // the port's mode and restart change at one core edge
  task automatic change_mode(input logic mode);
    @(posedge clk);
    #(0.1);
    fec_mode = mode;
    restart  = 1'b1;
    @(posedge clk);
    #(0.1);
    restart = 1'b0;
  endtask

  task automatic expect_seen(input logic mode, input string step);
    if (fec_mode_seen !== mode) begin
      fail($sformatf("%s: fec_mode_seen %b, expected %b", step, fec_mode_seen, mode));
    end
  endtask

  // loss of lock after a restart in RS-FEC mode, then lock again
  task automatic expect_relock(input string what, input int i);
    expect_unlock($sformatf("%s %0d", what, i));
    expect_seen(1'b1, what);
    exp_from  = gen_n;
    exp_state = EXP_LOCK;
    expect_lock($sformatf("%s %0d", what, i));
  endtask

  // Restarts with the mode kept, as on an interval change, and pairs a few
  // core cycles apart, the second arriving while the first is in flight.
  // No chunk may follow a restart pulse until the lane has locked again, and
  // the lane must end in the mode of the second pulse.
  task automatic port_restarts();
    for (int i = 0; i < 4; i++) begin
      mid_interval();
      change_mode(1'b1);
      exp_state = EXP_NONE;
      expect_relock("port restart", i);
    end

    for (int i = 0; i < 4; i++) begin
      mid_interval();
      change_mode(1'b1);
      exp_state = EXP_NONE;
      core_cycles_wait(1 + rand_below(8));
      change_mode(1'b1);
      expect_relock("two port restarts", i);
    end

    // to PCS mode and straight back
    for (int i = 0; i < 4; i++) begin
      mid_interval();
      change_mode(1'b0);
      exp_state = EXP_NONE;
      core_cycles_wait(rand_below(8));
      change_mode(1'b1);
      expect_relock("PCS mode and back", i);
    end

    // to RS-FEC mode and straight back, which must leave the lane in PCS mode
    mid_interval();
    change_mode(1'b0);
    exp_state = EXP_NONE;
    expect_unlock("PCS mode");
    for (int i = 0; i < 4; i++) begin
      mid_interval();
      change_mode(1'b1);
      core_cycles_wait(rand_below(8));
      change_mode(1'b0);
      core_cycles_wait(SEEN_LIMIT);
      expect_seen(1'b0, "RS-FEC mode and back");
      lane_cycles_wait(2 * cw_per_marker * LANE_BITS / SER_W);
      if (blk_lock != '0) begin
        fail($sformatf("RS-FEC mode and back %0d: lock %b in PCS mode", i, blk_lock));
      end
    end
    mid_interval();
    exp_from  = gen_n;
    exp_state = EXP_LOCK;
    change_mode(1'b1);
    expect_lock("RS-FEC mode after the pairs");
  endtask

endmodule
