// ============================================================================
// tb_lane_rx.sv : unit testbench for the lane front end
// ============================================================================

`timescale 1ns / 1fs

module tb;
  import mtsu_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================

  localparam real CORE_PERIOD = 1.0 / 0.575;
  localparam real LANE_NOMINAL = 64.0 / 25.78125;
  localparam int WATCHDOG = 2_000_000;
  localparam int LOCK_TIMEOUT = 40_000;
  localparam int SEEN_LIMIT = 40;
  localparam int CYCLES = 1 << CYCLE_W;
  localparam int BLOCK_SPAN = SLOTS * (BLOCK_W - 1);
  localparam int VALID_DRAIN = 60;
  localparam int ERROR_SPACING = 150;
  localparam int LONG_RUN = CYCLES + 4000;
  localparam int HISTORY_WORDS = 1 << 16;
  localparam int HISTORY_BITS = HISTORY_WORDS * SER_W;

  // ==========================================================================
  // Random numbers
  // ==========================================================================

  // xorshift64*, so both simulators see the same stimulus for one seed
  longint unsigned rng_q;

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

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_q = 64'h9e37_79b9_7f4a_7c15 ^ longint'(seed) * 64'h0000_0001_0000_01b3;
    void'(rand64());
    ppm         = (real'(rand_below(20001)) - 10000.0) / 100.0;
    lane_period = LANE_NOMINAL * (1.0 + ppm * 1.0e-6);
    lane_phase  = lane_period * real'(rand_below(1000)) / 1000.0;
    $display("seed %0d, lane clock %0.2f ppm, phase %0.4f ns", seed, ppm, lane_phase);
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
  logic      [FEC_LANES-1:0][MARKER_W-1:0] fec_marker = '0;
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
  // Transmit generator
  // ==========================================================================

  // One 66-bit block stream per PCS lane, bit-interleaved onto the lane.
  typedef struct {
    int                 lane;
    longint             seq;
    int                 start;
    logic [BLOCK_W-1:0] data;
  } sent_t;

  typedef struct {
    int    bit_index;
    sent_t entry;
  } start_t;

  logic   [BLOCK_W-1:0] tx_block       [ SLOTS];
  int                   tx_pos         [ SLOTS];
  int                   tx_skip        [ SLOTS];
  longint               tx_seq         [ SLOTS];
  int                   tx_bad         [ SLOTS];
  int                   tx_every       [ SLOTS];
  int                   tx_gap         [ SLOTS];
  int                   rotation;
  start_t               word_starts    [     $];
  sent_t                sent           [int];
  bit                   word_ok        [CYCLES];
  longint               sent_count = 0;
  logic   [  SER_W-1:0] history        [ SLOTS] [HISTORY_WORDS];
  int                   history_len    [ SLOTS];

  function automatic logic [BLOCK_W-1:0] new_block(input int lane);
    logic [BLOCK_W-1:0] b;
    b[BLOCK_W-1:HDR_W] = PAYLOAD_W'(rand64());
    b[HDR_W-1:0]       = rand_below(2) != 0 ? HDR_DATA : HDR_CTRL;
    if (tx_bad[lane] > 0) begin
      if (tx_gap[lane] == 0) begin
        b[HDR_W-1:0] = rand_below(2) != 0 ? 2'b00 : 2'b11;
        tx_bad[lane]--;
        tx_gap[lane] = tx_every[lane] - 1;
      end else begin
        tx_gap[lane]--;
      end
    end
    return b;
  endfunction

  function automatic void keep_bit(input int lane, input logic b);
    history[lane][history_len[lane]/SER_W][history_len[lane]%SER_W] = b;
    history_len[lane]++;
  endfunction

  function automatic logic history_bit(input int lane, input int index);
    return history[lane][index/SER_W][index%SER_W];
  endfunction

  function automatic logic next_bit(input int lane, input int bit_index);
    logic b;
    if (history_len[lane] >= HISTORY_BITS) begin
      $fatal(1, "PCS lane bit history full");
    end
    if (tx_skip[lane] > 0) begin
      tx_skip[lane]--;
      b = logic'(rand_below(2));
      keep_bit(lane, b);
      return b;
    end
    if (tx_pos[lane] == 0) begin
      start_t st;
      tx_block[lane] = new_block(lane);
      tx_seq[lane]++;
      st.bit_index   = bit_index;
      st.entry.lane  = lane;
      st.entry.seq   = tx_seq[lane];
      st.entry.start = history_len[lane];
      st.entry.data  = tx_block[lane];
      word_starts.push_back(st);
      sent_count++;
    end
    b = tx_block[lane][tx_pos[lane]];
    keep_bit(lane, b);
    tx_pos[lane] = (tx_pos[lane] == BLOCK_W - 1) ? 0 : tx_pos[lane] + 1;
    return b;
  endfunction

  initial begin
    rotation = 0;
    for (int l = 0; l < SLOTS; l++) begin
      tx_pos[l]      = 0;
      tx_seq[l]      = 0;
      tx_bad[l]      = 0;
      tx_every[l]    = 1;
      tx_gap[l]      = 0;
      history_len[l] = 0;
    end
    #(0.001);
    rotation = rand_below(SLOTS);
    for (int l = 0; l < SLOTS; l++) begin
      tx_skip[l] = rand_below(2 * BLOCK_W);
    end
  end

  // ==========================================================================
  // Lane driver and cycle counter check
  // ==========================================================================

  logic drive_valid = 1'b1;
  logic drove_valid = 1'b0;
  logic reset_pulse = 1'b0;
  int   last_count = 0;
  int   reset_edges = 0;

  initial begin
    logic [SER_W-1:0] word;
    int               count;
    logic             reset_at_edge;
    forever begin
      @(posedge lane_clk);
      reset_at_edge = lane_rst_n;
      #(0.05);
      count = gray_to_int(lane_gray);

      // counter: one step per edge, zero through a lane reset
      if (!reset_at_edge || !lane_rst_n || reset_pulse) begin
        reset_pulse = 1'b0;
        reset_edges = 0;
        if (count != 0) begin
          fail($sformatf("lane count %0d in lane reset", count));
        end
      end else begin
        reset_edges++;
        if (count == 0 && reset_edges <= 2) begin
          // released but not yet counting
        end else if (count != ((last_count + 1) % CYCLES)) begin
          fail($sformatf("lane count %0d after %0d", count, last_count));
        end
      end
      last_count     = count;

      // label the word captured at this edge
      word_ok[count] = drove_valid && lane_rst_n;
      foreach (word_starts[i]) begin
        sent[count*SER_W+word_starts[i].bit_index] = word_starts[i].entry;
      end
      word_starts.delete();

      // next word
      drove_valid = drive_valid;
      if (drive_valid) begin
        for (int j = 0; j < SER_W; j++) begin
          word[j]  = next_bit(rotation, j);
          rotation = (rotation == SLOTS - 1) ? 0 : rotation + 1;
        end
      end else begin
        word = rand64();
      end
      lane_data  = word;
      lane_valid = drive_valid;
    end
  end

  // ==========================================================================
  // Reference lock model and block checker
  // ==========================================================================

  typedef enum int {
    MODEL_HUNT,
    MODEL_LOCKED,
    MODEL_LOST
  } model_e;

  lane_cfg_t model_cfg = LANE_CFG_DEFAULT;
  model_e    model_state                  [SLOTS];
  int        model_win                    [SLOTS];
  int        model_bad                    [SLOTS];
  int        model_lost_start             [SLOTS];
  int        relocks_checked = 0;
  longint    last_seq                     [SLOTS];
  bit        gap_ok                       [SLOTS];
  int        slot_lane                    [SLOTS];
  int        exp_err                      [SLOTS];
  int        losses                       [SLOTS];
  int        locks                        [SLOTS];
  longint    delivered = 0;

  function automatic void model_reset_all(input bit lane_reset);
    for (int l = 0; l < SLOTS; l++) begin
      model_state[l] = MODEL_HUNT;
      if (lane_reset) begin
        slot_lane[l] = -1;
        exp_err[l]   = 0;
      end
    end
  endfunction

  initial begin
    for (int l = 0; l < SLOTS; l++) begin
      model_state[l] = MODEL_HUNT;
      last_seq[l]    = 0;
      gap_ok[l]      = 1'b0;
      slot_lane[l]   = -1;
      exp_err[l]     = 0;
      losses[l]      = 0;
      locks[l]       = 0;
    end
  end

  function automatic bit header_ok(input logic [BLOCK_W-1:0] b);
    return b[0] != b[1];
  endfunction

  function automatic void model_header(input int lane, input int slot, input bit ok);
    model_win[lane]++;
    if (!ok) begin
      model_bad[lane]++;
      exp_err[slot]++;
    end
    if (model_bad[lane] >= int'(model_cfg.lock_bad)) begin
      model_state[lane] = MODEL_LOST;
      losses[lane]++;
    end else if (model_win[lane] >= int'(model_cfg.lock_window)) begin
      model_win[lane] = 0;
      model_bad[lane] = 0;
    end
  endfunction

  // Block search after a loss of lock, on the PCS lane's own bits: the slip
  // drops the bit after the lost block, every invalid header slips one more
  // bit, and the block after lock_good valid headers is the first passed.
  function automatic int relock_start(input int lane, input int lost_start, input int limit);
    int pos;
    int good;
    pos  = lost_start + BLOCK_W + 1;
    good = 0;
    while (pos <= limit) begin
      if (history_bit(lane, pos) != history_bit(lane, pos + 1)) begin
        good++;
        pos += BLOCK_W;
        if (good >= int'(model_cfg.lock_good)) begin
          return pos;
        end
      end else begin
        good = 0;
        pos += BLOCK_W + 1;
      end
    end
    return -1;
  endfunction

  task automatic check_block(input lane_blk_t b);
    int    expected;
    int    key;
    int    lane;
    int    slot;
    int    last_word;
    sent_t e;

    key = int'(b.tag.cycle) * SER_W + int'(b.tag.bit_ofs);
    if (!sent.exists(key)) begin
      fail($sformatf("block with unknown tag cycle %0d bit %0d", b.tag.cycle, b.tag.bit_ofs));
    end
    e    = sent[key];
    lane = e.lane;
    slot = int'(b.slot);
    sent.delete(key);

    if (slot >= SLOTS) begin
      fail($sformatf("slot %0d out of range", slot));
    end
    if (b.blk !== e.data) begin
      fail($sformatf("lane %0d block %0d content %h, sent %h", lane, e.seq, b.blk, e.data));
    end

    // every word the block spans was sent with lane_valid high
    last_word = (int'(b.tag.bit_ofs) + BLOCK_SPAN) / SER_W;
    for (int w = 0; w <= last_word; w++) begin
      if (!word_ok[(int'(b.tag.cycle)+w)%CYCLES]) begin
        fail($sformatf("lane %0d block %0d spans an invalid word", lane, e.seq));
      end
    end

    // slot to PCS lane map holds until the next lane reset
    if (slot_lane[slot] < 0) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_lane[s] == lane) begin
          fail($sformatf("lane %0d seen on slots %0d and %0d", lane, s, slot));
        end
      end
      slot_lane[slot] = lane;
    end else if (slot_lane[slot] != lane) begin
      fail($sformatf("slot %0d carried lane %0d, now lane %0d", slot, slot_lane[slot], lane));
    end

    if (e.seq <= last_seq[lane]) begin
      fail($sformatf("lane %0d block %0d after block %0d", lane, e.seq, last_seq[lane]));
    end

    case (model_state[lane])
      MODEL_LOCKED: begin
        if (e.seq != last_seq[lane] + 1) begin
          if (!gap_ok[lane]) begin
            fail($sformatf(
                 "lane %0d skipped from block %0d to %0d in lock", lane, last_seq[lane], e.seq));
          end
          for (longint q = last_seq[lane] + 1; q < e.seq; q++) begin
            model_header(lane, slot, 1'b1);
          end
        end
      end
      MODEL_LOST: begin
        expected = relock_start(lane, model_lost_start[lane], e.start);
        if (e.start != expected) begin
          fail($sformatf(
               "lane %0d relocked with the block at bit %0d, expected bit %0d",
               lane,
               e.start,
               expected
               ));
        end
        relocks_checked++;
        model_state[lane] = MODEL_HUNT;
      end
      default: ;
    endcase

    if (model_state[lane] == MODEL_HUNT) begin
      model_state[lane] = MODEL_LOCKED;
      model_win[lane]   = 0;
      model_bad[lane]   = 0;
      locks[lane]++;
    end

    gap_ok[lane] = 1'b0;
    model_header(lane, slot, header_ok(e.data));
    if (model_state[lane] == MODEL_LOST) begin
      model_lost_start[lane] = e.start;
    end
    last_seq[lane] = e.seq;
    delivered++;
  endtask

  // ==========================================================================
  // Core-side monitor
  // ==========================================================================

  logic [SLOTS-1:0] seen_unlock = '0;
  bit               expect_no_blocks = 1'b0;

  // From a random start state a reset synchronizer output may already be
  // low, so it has no falling edge and the outputs clear at the first clock.
  always @(posedge clk) begin
    if (!rst_n || !lane_rst_n) begin
      if (blk_valid && core_cycles > 1) begin
        fail("block delivered during reset");
      end
    end else if (blk_valid) begin
      if (expect_no_blocks) begin
        fail("block delivered while lane_valid is low");
      end
      check_block(blk);
    end
    seen_unlock |= ~blk_lock;
  end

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

  // ==========================================================================
  // Test steps
  // ==========================================================================

  task automatic wait_all_locked(input string step);
    int t;
    t = 0;
    while (blk_lock != '1) begin
      core_cycles_wait(1);
      t++;
      if (t > LOCK_TIMEOUT) begin
        fail($sformatf("%s: slots not all locked (%b)", step, blk_lock));
      end
    end
    // let every slot deliver, which fills the slot map
    core_cycles_wait(400);
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_lane[s] < 0) begin
        fail($sformatf("%s: slot %0d locked but delivered nothing", step, s));
      end
    end
    $display("%0t %s: all slots locked", $realtime, step);
  endtask

  // settings crossing and a window boundary, with margin
  task automatic set_cfg(input int good, input int bad, input int window);
    lane_cfg.lock_good   = 8'(good);
    lane_cfg.lock_bad    = 8'(bad);
    lane_cfg.lock_window = 10'(window);
    core_cycles_wait(40);
    model_cfg = lane_cfg;
  endtask

  task automatic check_hdr_err(input string step);
    core_cycles_wait(40);
    for (int s = 0; s < SLOTS; s++) begin
      if (int'(hdr_err[s]) != exp_err[s]) begin
        fail($sformatf(
             "%s: slot %0d header errors %0d, expected %0d", step, s, hdr_err[s], exp_err[s]));
      end
    end
  endtask

  function automatic int slot_of_lane(input int lane);
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_lane[s] == lane) begin
        return s;
      end
    end
    return -1;
  endfunction

  function automatic void inject(input int lane, input int count, input int every);
    tx_every[lane] = every;
    tx_gap[lane]   = 0;
    tx_bad[lane]   = count;
  endfunction

  // no error for more than a window, so the model and the slots agree on
  // the bad-header count when lock_bad changes
  task automatic quiet();
    lane_cycles_wait(SLOTS * (int'(model_cfg.lock_window) + 8) * 2);
  endtask

  task automatic steady_errors(input int lane_cycles, input string step);
    int injected;
    int t;
    injected = 0;
    t        = 0;
    while (t < lane_cycles) begin
      lane_cycles_wait(ERROR_SPACING);
      t += ERROR_SPACING;
      inject(rand_below(SLOTS), 1, 1);
      injected++;
    end
    lane_cycles_wait(200);
    check_hdr_err(step);
    $display("%0t %s: %0d single header errors counted", $realtime, step, injected);
  endtask

  // A window boundary can split a burst, so it takes 2 * lock_bad - 1 bad
  // headers to be sure of a loss of lock.
  task automatic burst(input int lane, input string step);
    int slot;
    int lost_before;
    int length;
    length            = 2 * int'(model_cfg.lock_bad) - 1;
    slot              = slot_of_lane(lane);
    lost_before       = losses[lane];
    seen_unlock[slot] = 1'b0;
    inject(lane, length, 1);
    lane_cycles_wait(length * 6 + 200);
    if (losses[lane] == lost_before) begin
      fail($sformatf("%s: model saw no loss of lock on lane %0d", step, lane));
    end
    if (!seen_unlock[slot]) begin
      fail($sformatf("%s: slot %0d never dropped lock", step, slot));
    end
    wait_all_locked(step);
    check_hdr_err(step);
  endtask

  // Bad headers every fourth block stay within lock_bad per window only
  // when the window is short, so this fails if the window never changed.
  task automatic spaced(input int lane, input string step);
    int lost_before;
    lost_before = losses[lane];
    inject(lane, 6, 4);
    lane_cycles_wait(6 * 4 * 6 + 200);
    if (losses[lane] != lost_before || tx_bad[lane] != 0) begin
      fail($sformatf("%s: lane %0d lost lock on spaced errors", step, lane));
    end
    check_hdr_err(step);
  endtask

  task automatic lane_reset(input real hold, input string step);
    #(lane_period * real'(rand_below(1000)) / 1000.0);
    lane_rst_n  = 1'b0;
    reset_pulse = 1'b1;
    sent.delete();
    model_reset_all(1'b1);
    #(hold);
    if (lane_gray != '0) begin
      fail($sformatf("%s: lane count not cleared", step));
    end
    lane_rst_n = 1'b1;

    // first core cycle after reset
    @(posedge clk);
    if (blk_valid) begin
      fail($sformatf("%s: block valid in the first cycle", step));
    end
  endtask

  // one restart pulse, or two a few core cycles apart
  task automatic port_restart(input bit twice, input string step);
    quiet();
    for (int pulse = 0; pulse <= int'(twice); pulse++) begin
      core_cycles_wait(pulse * (1 + rand_below(8)));
      restart = 1'b1;
      core_cycles_wait(1);
      restart = 1'b0;
      for (int l = 0; l < SLOTS; l++) begin
        gap_ok[l] = 1'b1;
      end
    end
    core_cycles_wait(1);
    if (blk_valid) begin
      fail($sformatf("%s: block delivered after the restart pulse", step));
    end
    core_cycles_wait(200);
    if (blk_lock != '1) begin
      fail($sformatf("%s: lock %b", step, blk_lock));
    end
    for (int l = 0; l < SLOTS; l++) begin
      if (gap_ok[l]) begin
        fail($sformatf("%s: lane %0d delivered nothing after the restart", step, l));
      end
    end
  endtask

  // The register block returns lane_cfg to its reset value during a core
  // reset, so the front end must take the defaults again even when they
  // equal what the core side last held.
  task automatic core_reset(input bit write_first, input string step);
    int gray_before;
    int gray_step;

    quiet();
    @(posedge clk);
    #(0.1);
    for (int l = 0; l < SLOTS; l++) begin
      gap_ok[l] = 1'b1;
    end
    gray_before = gray_to_int(lane_gray);
    rst_n       = 1'b0;
    lane_cfg    = LANE_CFG_DEFAULT;
    core_cycles_wait(10 + rand_below(60));
    if (blk_lock != '0 || hdr_err != '0) begin
      fail($sformatf("%s: core status not cleared", step));
    end
    @(posedge clk);
    #(0.1);
    rst_n = 1'b1;

    // first core cycle after reset
    @(posedge clk);
    if (blk_valid) begin
      fail($sformatf("%s: block valid in the first cycle", step));
    end
    #(0.1);
    gray_step = (gray_to_int(lane_gray) - gray_before + CYCLES) % CYCLES;
    if (gray_step == 0 || gray_step > 200) begin
      fail($sformatf("%s: lane count moved by %0d", step, gray_step));
    end
    if (write_first) begin
      set_cfg(24, 5, 64);
    end else begin
      set_cfg(int'(LANE_CFG_DEFAULT.lock_good), int'(LANE_CFG_DEFAULT.lock_bad),
              int'(LANE_CFG_DEFAULT.lock_window));
    end
    if (blk_lock != '1) begin
      fail($sformatf("%s: lock not kept (%b)", step, blk_lock));
    end
    core_cycles_wait(200);
    for (int l = 0; l < SLOTS; l++) begin
      if (gap_ok[l]) begin
        fail($sformatf("%s: lane %0d delivered nothing after reset", step, l));
      end
    end
    check_hdr_err(step);
    $display("%0t %s: lock and counts kept", $realtime, step);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    lane_cfg = LANE_CFG_DEFAULT;

    // both resets with an edge, released at random points
    #(0.001);
    cycle_resets(lane_period * 0.37);

    // first core cycle after reset: nothing out, and a settings write
    @(posedge clk);
    if (blk_valid) begin
      fail("block valid in the first cycle after core reset");
    end
    #(0.1);
    set_cfg(32, 8, 64);

    // ------------------------------------------------------------------------
    // Lock and steady traffic
    // ------------------------------------------------------------------------

    wait_all_locked("initial lock");
    steady_errors(LONG_RUN, "steady traffic through a count wrap");

    // ------------------------------------------------------------------------
    // Burst of bad headers
    // ------------------------------------------------------------------------

    burst(rand_below(SLOTS), "burst");

    // ------------------------------------------------------------------------
    // Settings change in lock
    // ------------------------------------------------------------------------

    quiet();
    set_cfg(32, 3, 64);
    burst(rand_below(SLOTS), "lock_bad change");
    steady_errors(3000, "after lock_bad change");

    // ------------------------------------------------------------------------
    // lane_valid low, with a window change while unlocked
    // ------------------------------------------------------------------------

    seen_unlock = '0;
    drive_valid = 1'b0;
    lane_cycles_wait(VALID_DRAIN);
    expect_no_blocks = 1'b1;
    model_reset_all(1'b0);
    set_cfg(16, 3, 8);
    lane_cycles_wait(100 + rand_below(100));
    if (blk_lock != '0 || seen_unlock != '1) begin
      fail($sformatf("lane_valid low: lock %b", blk_lock));
    end
    expect_no_blocks = 1'b0;
    drive_valid      = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      slot_lane[s] = -1;
    end
    wait_all_locked("lane_valid low");
    spaced(rand_below(SLOTS), "lock_window change");
    steady_errors(2000, "after lane_valid low");

    // ------------------------------------------------------------------------
    // Lane reset in mid-traffic
    // ------------------------------------------------------------------------

    lane_reset(lane_period * real'(2 + rand_below(40)), "lane reset");
    #(0.1);
    set_cfg(20, 3, 64);
    wait_all_locked("lane reset");
    burst(rand_below(SLOTS), "settings after lane reset");
    steady_errors(2000, "after lane reset");

    // a pulse shorter than the core side takes to drain its FIFO
    lane_reset(lane_period * real'(1 + rand_below(15)) / 10.0, "short lane reset");
    wait_all_locked("short lane reset");
    steady_errors(2000, "after short lane reset");

    // ------------------------------------------------------------------------
    // Core reset in mid-traffic
    // ------------------------------------------------------------------------

    core_reset(1'b0, "core reset to default settings");
    burst(rand_below(SLOTS), "default settings resent");
    steady_errors(2000, "after core reset");

    core_reset(1'b1, "core reset with settings write");
    burst(rand_below(SLOTS), "settings after core reset");
    steady_errors(2000, "after second core reset");

    // ------------------------------------------------------------------------
    // RS-FEC restart and mode change
    // ------------------------------------------------------------------------

    // a search request has no effect in PCS mode
    fec_restart = 1'b1;
    core_cycles_wait(1);
    fec_restart = 1'b0;
    lane_cycles_wait(100);
    if (blk_lock != '1) begin
      fail($sformatf("search request in PCS mode: lock %b", blk_lock));
    end
    steady_errors(1000, "after a search request in PCS mode");

    // A port restart in PCS mode, as on an interval change, keeps block
    // lock. The blocks in flight are dropped and the lanes go on in lock.
    port_restart(1'b0, "port restart in PCS mode");
    port_restart(1'b1, "two port restarts in PCS mode");
    steady_errors(1000, "after port restarts in PCS mode");

    // RS-FEC mode drops every slot and finds no marker in a PCS stream
    for (int e = 0; e < FEC_LANES; e++) begin
      fec_marker[e] = MARKER_W'(rand64());
    end
    seen_unlock = '0;
    fec_mode    = 1'b1;
    restart     = 1'b1;
    core_cycles_wait(1);
    restart = 1'b0;
    expect_no_blocks = 1'b1;
    model_reset_all(1'b0);
    lane_cycles_wait(2000);
    if (blk_lock != '0 || seen_unlock != '1 || hdr_err != '0) begin
      fail($sformatf("RS-FEC mode: lock %b, header errors not hidden", blk_lock));
    end
    fec_mode = 1'b0;
    restart  = 1'b1;
    core_cycles_wait(1);
    restart          = 1'b0;
    expect_no_blocks = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      slot_lane[s] = -1;
    end
    wait_all_locked("mode change back to PCS");
    burst(rand_below(SLOTS), "after mode change back to PCS");
    steady_errors(2000, "after mode change back to PCS");

    // ------------------------------------------------------------------------
    // Summary
    // ------------------------------------------------------------------------

    for (int l = 0; l < SLOTS; l++) begin
      $display("lane %0d: %0d locks, %0d losses, last block %0d", l, locks[l], losses[l],
               last_seq[l]);
    end
    $display("%0d blocks sent, %0d delivered and checked, %0d relock points checked", sent_count,
             delivered, relocks_checked);
    if (delivered < sent_count / 2) begin
      fail("too few blocks delivered");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
