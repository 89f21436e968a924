// ============================================================================
// tb_marker_lock.sv : marker lock engines and round window
// ============================================================================

`timescale 1ns / 1fs

module tb_marker_lock;
  import mtsu_pkg::*;

  localparam int INTERVAL = 256;
  localparam int MARKER_BASE = 100;
  localparam int LATENCY = 4;
  localparam int FAULT_LEN = 1000;
  localparam int WATCHDOG = 200_000;
  localparam int VALID_PCT = 70;
  localparam int SLIP_LATER = 5;
  localparam int SLIP_EARLIER = 3;
  localparam int EARLY_LIMIT = CFG_DEFAULT.deskew_depth + FAULT_MARGIN;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;

  always #0.87 clk = !clk;

  marker_cfg_t                                marker_cfg;
  logic        [    LANES-1:0]                in_valid;
  lane_blk_t   [    LANES-1:0]                in_blk;
  logic        [    LANES-1:0][    SLOTS-1:0] blk_lock;
  logic        [PCS_LANES-1:0]                port_held;
  logic                                       round_open;
  logic        [    LANES-1:0]                out_valid;
  ml_blk_t     [    LANES-1:0]                out_blk;
  ml_map_t     [    LANES-1:0]                map;
  logic        [    LANES-1:0][PCS_LANES-1:0] held;
  logic        [    LANES-1:0]                marker_seen;
  logic        [    LANES-1:0][    SLOTS-1:0] mismatch;
  logic                                       fec_mode = 1'b0;
  logic                                       restart = 1'b0;
  logic        [ INTERVAL_W-1:0]              interval;
  logic        [    LANES-1:0]                drop;

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    mtsu_marker_lock u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .marker_cfg (marker_cfg),
      .fec_mode   (fec_mode),
      .restart    (restart),
      .interval   (interval),
      .in_valid   (in_valid[l]),
      .in_blk     (in_blk[l]),
      .blk_lock   (blk_lock[l]),
      .port_held  (port_held),
      .round_open (round_open),
      .out_valid  (out_valid[l]),
      .out_blk    (out_blk[l]),
      .map        (map[l]),
      .held       (held[l]),
      .marker_seen(marker_seen[l]),
      .mismatch   (mismatch[l]),
      .drop       (drop[l])
    );
  end

  always_comb begin
    port_held = '0;
    for (int l = 0; l < LANES; l++) begin
      port_held |= held[l];
    end
  end

  mtsu_marker_round u_round (
    .clk        (clk),
    .rst_n      (rst_n),
    .marker_seen(marker_seen),
    .round_open (round_open)
  );

  // ==========================================================================
  // Stream model
  // ==========================================================================

  int unsigned                lane_of  [    LANES] [SLOTS];
  int unsigned                skew     [PCS_LANES];
  int unsigned                block_num[PCS_LANES];
  int unsigned                slot_ptr [    LANES];
  logic        [MARKER_W-1:0] table_m  [PCS_LANES];

  typedef enum int {
    CORRUPT_M0,
    CORRUPT_IDLE,
    CORRUPT_HDR_00,
    CORRUPT_HDR_11
  } corrupt_e;

  // corruption requests per PCS lane, counted in markers
  int unsigned             corrupt_left[PCS_LANES];
  corrupt_e                corrupt_kind[PCS_LANES];
  // block number forced to a data block, per PCS lane
  int                      force_data  [PCS_LANES];
  // lanes whose blocks are withheld (block lock lost)
  logic        [LANES-1:0] lane_down;

  lane_blk_t               sent_q      [    LANES] [$];

  function automatic block_t marker_block(input logic [MARKER_W-1:0] m, input bit corrupt,
                                          input corrupt_e kind);
    block_t b;
    b.hdr            = HDR_CTRL;
    b.payload[23:0]  = m;
    b.payload[31:24] = 8'($urandom);
    b.payload[55:32] = ~m;
    b.payload[63:56] = 8'($urandom);
    if (corrupt) begin
      case (kind)
        CORRUPT_M0:     b.payload[0] = !b.payload[0];
        CORRUPT_IDLE:   b.payload = {56'h0, BT_IDLE};
        CORRUPT_HDR_00: b.hdr = 2'b00;
        CORRUPT_HDR_11: b.hdr = 2'b11;
        default:        b.payload[0] = !b.payload[0];
      endcase
    end
    return b;
  endfunction

  function automatic block_t data_block();
    block_t b;
    b.hdr     = HDR_DATA;
    b.payload = {$urandom, $urandom};
    return b;
  endfunction

  function automatic block_t filler_block();
    block_t b;
    if ($urandom_range(0, 9) == 0) begin
      b.hdr     = HDR_CTRL;
      b.payload = {56'h0, BT_IDLE};
    end else begin
      b = data_block();
    end
    return b;
  endfunction

  // marker by content for PCS lane k
  function automatic bit own_marker(input block_t b, input int unsigned k);
    return (b.hdr == HDR_CTRL) && (b.payload[23:0] == table_m[k]) &&
        (b.payload[55:32] == ~table_m[k]);
  endfunction

  // first block number from start that carries the marker at this skew
  function automatic int unsigned next_marker(input int unsigned start,
                                              input int unsigned lane_skew);
    int unsigned n;
    n = start;
    while (((n + INTERVAL - lane_skew) % INTERVAL) != MARKER_BASE) begin
      n++;
    end
    return n;
  endfunction

  // ==========================================================================
  // Expected lock state, from the stimulus
  // ==========================================================================

  bit          exp_locked         [    LANES] [SLOTS];
  bit          exp_early          [    LANES] [SLOTS];
  int unsigned exp_seen           [    LANES] [SLOTS];
  int unsigned exp_need           [    LANES] [SLOTS];
  int unsigned exp_miss           [    LANES] [SLOTS];
  int unsigned exp_since          [    LANES] [SLOTS];
  int unsigned slip_block         [PCS_LANES];
  int unsigned slip_count = 0;
  int unsigned errors = 0;
  int unsigned mismatch_count = 0;
  int unsigned seen_count = 0;
  int unsigned relock_count = 0;
  int unsigned early_count = 0;

  `include "tb_marker_lock_common.svh"

  task automatic expect_restart();
    for (int l = 0; l < LANES; l++) begin
      for (int s = 0; s < SLOTS; s++) begin
        exp_locked[l][s] = 0;
        exp_early[l][s]  = 0;
        exp_seen[l][s]   = 0;
        exp_need[l][s]   = 2;
        exp_miss[l][s]   = 0;
        exp_since[l][s]  = 0;
      end
      sent_q[l].delete();
    end
  endtask

  task automatic check_output(input int l);
    lane_blk_t   e;
    int unsigned s;
    int unsigned k;
    bit          own;
    bit          at_position;
    bit          slipped;
    bit          exp_marker;
    bit          exp_seen_pulse;
    bit          exp_mismatch;
    bit          locked_before;
    bit          found;

    pop_sent(l, "block", e, found);
    if (!found) begin
      return;
    end
    s = e.slot;
    k = lane_of[l][s];

    // A locked slot takes the interval-th block after its last marker as the
    // marker position. A data block there, or its own marker elsewhere, is a
    // slip. Any other content there is a counted mismatch.
    locked_before  = exp_locked[l][s];
    own            = own_marker(e.blk, k);
    at_position    = locked_before && (exp_since[l][s] + 1 == INTERVAL);
    slipped        = locked_before && (at_position ? (e.blk.hdr == HDR_DATA) : own);
    exp_marker     = at_position ? !slipped : own;
    exp_seen_pulse = at_position && !slipped;
    exp_mismatch   = exp_seen_pulse && !own;

    if (out_blk[l].marker != exp_marker) begin
      fail($sformatf(
           "lane %0d slot %0d: marker flag %0b, expected %0b", l, s, out_blk[l].marker, exp_marker
           ));
    end
    if (mismatch[l][s] != exp_mismatch) begin
      fail($sformatf(
           "lane %0d slot %0d: mismatch %0b, expected %0b", l, s, mismatch[l][s], exp_mismatch));
    end
    if (marker_seen[l] != exp_seen_pulse) begin
      fail($sformatf("lane %0d slot %0d: marker_seen %0b", l, s, marker_seen[l]));
    end
    mismatch_count += int'(exp_mismatch);
    seen_count += int'(exp_seen_pulse);

    // lock transitions, unless block lock clears the slot at this edge
    if (!blk_lock[l][s]) begin
      return;
    end else if (slipped) begin
      // the slipped marker itself does not relock, the next one does
      exp_locked[l][s] = 0;
      exp_seen[l][s]   = 0;
      exp_need[l][s]   = 1;
      exp_miss[l][s]   = 0;
      slip_block[k]    = e.tag.cycle;
      slip_count++;
    end else if (at_position) begin
      exp_since[l][s] = 0;
      if (!own) begin
        exp_miss[l][s]++;
        if (exp_miss[l][s] == 4) begin
          exp_locked[l][s] = 0;
          exp_seen[l][s]   = 0;
          exp_need[l][s]   = 1;
          exp_miss[l][s]   = 0;
        end
      end else begin
        exp_miss[l][s] = 0;
      end
    end else if (locked_before || exp_early[l][s]) begin
      exp_since[l][s]++;
    end else if (own) begin
      exp_seen[l][s]++;
      exp_since[l][s] = 0;
      if (exp_seen[l][s] >= exp_need[l][s]) begin
        exp_miss[l][s] = 0;
        if (exp_need[l][s] == 2 || round_open_last) begin
          exp_locked[l][s] = 1;
          relock_count += int'(exp_need[l][s] == 1);
        end else begin
          // leads every locked lane, locks when the round window opens
          exp_early[l][s] = 1;
        end
      end
    end

    if (exp_locked[l][s] && (map[l].lane[s] != PCS_W'(k))) begin
      fail($sformatf("lane %0d slot %0d: locked to %0d, expected %0d", l, s, map[l].lane[s], k));
    end
  endtask

  task automatic check_state();
    logic [PCS_LANES-1:0] exp_held;
    for (int l = 0; l < LANES; l++) begin
      exp_held = '0;
      for (int s = 0; s < SLOTS; s++) begin
        if (exp_early[l][s] && map[l].locked[s]) begin
          exp_early[l][s]  = 0;
          exp_locked[l][s] = 1;
          relock_count++;
          early_count++;
        end else if (exp_early[l][s] && (exp_since[l][s] >= EARLY_LIMIT)) begin
          fail($sformatf(
               "lane %0d slot %0d: no lock within %0d blocks of a leading marker", l, s, EARLY_LIMIT
               ));
          exp_early[l][s] = 0;
        end
        if (map[l].locked[s] != exp_locked[l][s]) begin
          fail(
            $sformatf(
            "lane %0d slot %0d: locked %0b, expected %0b", l, s, map[l].locked[s], exp_locked[l][s]
            ));
          exp_locked[l][s] = map[l].locked[s];
        end
        if (exp_locked[l][s]) begin
          exp_held[lane_of[l][s]] = 1'b1;
        end
      end
      if (held[l] != exp_held) begin
        fail($sformatf("lane %0d: held %h, expected %h", l, held[l], exp_held));
      end
    end
  endtask

  // ==========================================================================
  // Driver and monitor
  // ==========================================================================

  bit          traffic_on = 0;
  bit          reset_req = 1;
  bit          first_after_reset;
  int unsigned cycle = 0;
  bit          round_open_last = 0;

  always @(negedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog expired");
    end

    // monitor: outputs of the last edge, and block lock as that edge saw it
    if (rst_n) begin
      for (int l = 0; l < LANES; l++) begin
        if (out_valid[l]) begin
          check_output(l);
        end else if (mismatch[l] != '0 || marker_seen[l]) begin
          fail($sformatf("lane %0d: event without a block", l));
        end
        if (drop[l]) begin
          fail($sformatf("lane %0d: FEC drop in PCS mode", l));
        end
        for (int s = 0; s < SLOTS; s++) begin
          if (!blk_lock[l][s]) begin
            exp_locked[l][s] = 0;
            exp_early[l][s]  = 0;
            exp_seen[l][s]   = 0;
            exp_need[l][s]   = 1;
            exp_miss[l][s]   = 0;
          end
        end
      end
      check_state();
    end else begin
      if ((cycle > 1) && (out_valid != '0)) begin
        fail("output during reset");
      end
      expect_restart();
    end

    // round window as the next edge sees it
    round_open_last = round_open;

    // driver, with a block forced into the first cycle after reset
    first_after_reset = reset_req == 1'b0 && rst_n == 1'b0;
    rst_n             = !reset_req;
    in_valid          = '0;
    if (traffic_on && (first_after_reset || ($urandom_range(0, 99) < VALID_PCT))) begin
      for (int l = 0; l < LANES; l++) begin
        int unsigned s;
        int unsigned k;
        bit          is_marker;
        bit          corrupt;
        bit          forced;
        lane_blk_t   b;

        s           = slot_ptr[l];
        k           = lane_of[l][s];
        slot_ptr[l] = (s == SLOTS - 1) ? 0 : s + 1;
        is_marker   = ((block_num[k] + INTERVAL - skew[k]) % INTERVAL) == MARKER_BASE;
        corrupt     = 0;
        if (is_marker && corrupt_left[k] != 0) begin
          corrupt = 1;
          corrupt_left[k]--;
        end
        forced        = (force_data[k] == int'(block_num[k]));
        b.slot        = SLOT_W'(s);
        b.tag.cycle   = CYCLE_W'(block_num[k]);
        b.tag.bit_ofs = BITOFS_W'(k);
        if (is_marker) begin
          b.blk = marker_block(table_m[k], corrupt, corrupt_kind[k]);
        end else if (forced) begin
          b.blk = data_block();
        end else begin
          b.blk = filler_block();
        end
        block_num[k]++;
        drive_block(l, b);
      end
    end
    for (int l = 0; l < LANES; l++) begin
      blk_lock[l] = lane_down[l] ? '0 : '1;
    end
  end

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  task automatic run_blocks(input int unsigned blocks);
    int unsigned start_num;
    start_num = block_num[0];
    while (block_num[0] < start_num + blocks) begin
      @(negedge clk);
    end
  endtask

  task automatic expect_all_locked(input string when);
    for (int l = 0; l < LANES; l++) begin
      if (map[l].locked != '1) begin
        fail($sformatf("%s: lane %0d locked %b", when, l, map[l].locked));
      end
    end
    if (port_held != '1) begin
      fail($sformatf("%s: port_held %h", when, port_held));
    end
  endtask

  // Move PCS lane k by delta blocks halfway between two of its markers, and
  // return the block at which its lock must drop. A later slip leaves the
  // old marker position to a data block, an earlier one brings the marker
  // ahead of it.
  task automatic slip_lane(input int unsigned k, input int delta, output int unsigned loss_block);
    int unsigned old_skew;
    while (((block_num[k] + INTERVAL - skew[k]) % INTERVAL) != MARKER_BASE + INTERVAL / 2) begin
      @(negedge clk);
    end
    old_skew = skew[k];
    skew[k]  = int'(old_skew) + delta;
    if (delta > 0) begin
      loss_block    = next_marker(block_num[k], old_skew);
      force_data[k] = int'(loss_block);
    end else begin
      loss_block = next_marker(block_num[k], skew[k]);
    end
  endtask

  task automatic expect_slip(input string when, input int unsigned k, input int unsigned loss_block,
                             input int unsigned slips, input int unsigned mismatches);
    if (slip_count != slips) begin
      fail($sformatf("%s: %0d slips, expected %0d", when, slip_count, slips));
    end
    if (slip_block[k] != (loss_block % (1 << CYCLE_W))) begin
      fail($sformatf("%s: lock lost at block %0d, expected %0d", when, slip_block[k], loss_block));
    end
    if (mismatch_count != mismatches) begin
      fail($sformatf("%s: mismatch count %0d, expected %0d", when, mismatch_count, mismatches));
    end
  endtask

  int unsigned loss_block;
  int unsigned fault_lane;
  int unsigned latest;
  int unsigned perm       [PCS_LANES];

  initial begin
    rst_n = 1'b0;
    read_seed();

    // distinct table values and a random slot map
    make_table();
    for (int k = 0; k < PCS_LANES; k++) begin
      perm[k]         = k;
      block_num[k]    = 0;
      corrupt_left[k] = 0;
      corrupt_kind[k] = CORRUPT_M0;
      force_data[k]   = -1;
      slip_block[k]   = 0;
    end
    perm.shuffle();
    for (int l = 0; l < LANES; l++) begin
      for (int s = 0; s < SLOTS; s++) begin
        lane_of[l][s] = perm[l*SLOTS+s];
      end
      slot_ptr[l] = 0;
    end

    // lane 0 carries the earliest PCS lane, physical lane 1 is faulted later
    for (int k = 0; k < PCS_LANES; k++) begin
      skew[k] = 3 + $urandom_range(0, 17);
    end
    skew[lane_of[0][0]] = 0;
    latest              = lane_of[2][0];
    skew[latest]        = 25;
    fault_lane          = 1;

    // the engines take the port's interval, never the register's
    marker_cfg.interval = '0;
    interval            = INTERVAL_W'(INTERVAL);
    for (int k = 0; k < PCS_LANES; k++) begin
      marker_cfg.table_m[k] = table_m[k];
    end
    lane_down = '0;
    in_valid  = '0;
    in_blk    = '0;
    blk_lock  = '1;
    expect_restart();

    repeat (5) @(negedge clk);
    reset_req  = 0;
    traffic_on = 1;

    // initial lock on the second marker
    run_blocks(3 * INTERVAL);
    expect_all_locked("initial lock");

    // one corrupted marker on a locked lane
    corrupt_left[lane_of[3][2]] = 1;
    run_blocks(2 * INTERVAL);
    expect_all_locked("single mismatch");
    if (mismatch_count != 1) begin
      fail($sformatf("mismatch count %0d after one error", mismatch_count));
    end

    // four in a row drop lock, the next good marker relocks at once
    corrupt_left[latest] = 4;
    run_blocks(5 * INTERVAL + INTERVAL / 2);
    expect_all_locked("relock after mismatches");
    if ((mismatch_count != 5) || (relock_count != 1)) begin
      fail($sformatf(
           "%0d mismatches and %0d relocks after four errors", mismatch_count, relock_count));
    end

    // control block in place of a marker
    corrupt_kind[lane_of[1][1]] = CORRUPT_IDLE;
    corrupt_left[lane_of[1][1]] = 1;
    run_blocks(2 * INTERVAL);
    expect_all_locked("idle block at marker position");
    if (mismatch_count != 6) begin
      fail($sformatf("mismatch count %0d after an idle block", mismatch_count));
    end

    // sync header errors in two markers in a row
    corrupt_kind[lane_of[2][3]] = CORRUPT_HDR_00;
    corrupt_left[lane_of[2][3]] = 1;
    corrupt_kind[lane_of[3][1]] = CORRUPT_HDR_11;
    corrupt_left[lane_of[3][1]] = 2;
    run_blocks(3 * INTERVAL);
    expect_all_locked("sync header errors");
    if ((mismatch_count != 9) || (relock_count != 1) || (slip_count != 0)) begin
      fail($sformatf(
           "%0d mismatches, %0d relocks and %0d slips after header errors",
           mismatch_count,
           relock_count,
           slip_count
           ));
    end

    // slip later, a data block lands on the marker position
    slip_lane(lane_of[0][2], SLIP_LATER, loss_block);
    run_blocks(INTERVAL);
    expect_slip("slip later", lane_of[0][2], loss_block, 1, 9);
    run_blocks(INTERVAL);
    expect_all_locked("relock after later slip");

    // slip earlier, the own marker comes ahead of its position
    slip_lane(lane_of[3][4], -SLIP_EARLIER, loss_block);
    run_blocks(INTERVAL);
    expect_slip("slip earlier", lane_of[3][4], loss_block, 2, 9);
    run_blocks(2 * INTERVAL);
    expect_all_locked("relock after earlier slip");
    if (relock_count != 3) begin
      fail($sformatf("%0d relocks after two slips", relock_count));
    end

    // block lock lost for a thousand blocks
    lane_down[fault_lane] = 1'b1;
    run_blocks(FAULT_LEN);
    lane_down[fault_lane] = 1'b0;
    run_blocks(INTERVAL + 30);
    expect_all_locked("relock after lane fault");
    if (relock_count < 8) begin
      fail($sformatf("only %0d fast relocks", relock_count));
    end

    // The lane that carries the earliest PCS lane returns, and its marker
    // leads every locked lane into the round window.
    lane_down[0] = 1'b1;
    run_blocks(FAULT_LEN);
    lane_down[0] = 1'b0;
    run_blocks(INTERVAL + 30);
    expect_all_locked("relock of the leading lane");
    if (early_count == 0) begin
      fail("no relock on a marker ahead of the round window");
    end

    // reset in mid-traffic, with a block in the first cycle after it
    run_blocks(INTERVAL / 3);
    reset_req = 1;
    repeat (3) @(negedge clk);
    reset_req = 0;
    run_blocks(3 * INTERVAL);
    expect_all_locked("lock after reset");

    // RS-FEC mode for a few cycles drops every lock, and back in PCS mode
    // each slot needs two markers again
    traffic_on = 0;
    repeat (LATENCY + 1) @(negedge clk);
    @(posedge clk);
    #0.1;
    fec_mode = 1'b1;
    restart  = 1'b1;
    @(posedge clk);
    #0.1;
    restart = 1'b0;
    expect_restart();
    repeat (5) @(negedge clk);
    fec_mode = 1'b0;
    restart  = 1'b1;
    @(negedge clk);
    restart = 1'b0;
    repeat (4) @(negedge clk);
    for (int l = 0; l < LANES; l++) begin
      if (map[l].locked != '0) begin
        fail($sformatf("mode change: lane %0d locked %b", l, map[l].locked));
      end
    end
    traffic_on = 1;
    run_blocks(3 * INTERVAL);
    expect_all_locked("lock after a mode change");

    // a new interval drops every lock
    traffic_on = 0;
    repeat (LATENCY + 1) @(negedge clk);
    // the edge after the change clears the state, and the monitor follows
    @(posedge clk);
    #0.1;
    interval = INTERVAL_W'(INTERVAL + 1);
    restart  = 1'b1;
    @(posedge clk);
    #0.1;
    restart = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      for (int s = 0; s < SLOTS; s++) begin
        exp_locked[l][s] = 0;
      end
    end
    repeat (10) @(negedge clk);

    $display("mismatches %0d, markers seen %0d, fast relocks %0d, %0d of them early",
             mismatch_count, seen_count, relock_count, early_count);
    end_test();
  end

endmodule
