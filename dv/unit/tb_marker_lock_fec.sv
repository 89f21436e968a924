// ============================================================================
// tb_marker_lock_fec.sv : marker lock engines in RS-FEC mode
// ============================================================================

`timescale 1ns / 1fs

module tb_marker_lock_fec;
  import mtsu_pkg::*;

  localparam int INTERVAL = 256;
  localparam int SPACING = INTERVAL * 5;
  localparam int MARKER_BASE = 100;
  localparam int LATENCY = 4;
  localparam int FAULT_LEN = 1000 * 5;
  localparam int WATCHDOG = 400_000;
  localparam int VALID_PCT = 70;
  localparam int EARLY_CHUNKS = (CFG_DEFAULT.deskew_depth + FAULT_MARGIN) * 5;

  // The leading lane's marker comes more chunks ahead of the others than
  // the PCS early window holds in blocks.
  localparam int LEAD = CFG_DEFAULT.deskew_depth + FAULT_MARGIN + 10;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;

  always #0.87 clk = !clk;

  marker_cfg_t                                marker_cfg;
  logic                                       fec_mode;
  logic                                       restart;
  logic        [ INTERVAL_W-1:0]              interval;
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
  // Chunk streams
  // ==========================================================================

  // Physical lane l carries FEC lane fec_of[l]. Its marker chunk holds the
  // 64 bits of that PCS lane's marker and two bits of the next marker.
  logic        [MARKER_W-1:0] table_m             [PCS_LANES];
  int unsigned                fec_of              [    LANES];
  int unsigned                skew                [    LANES];
  int unsigned                chunk_num           [    LANES];
  int unsigned                corrupt_left        [    LANES];
  bit                         lane_down           [    LANES];
  bit                         release_wait        [    LANES];
  bit                         misaligned          [    LANES];
  bit                         fake_first          [    LANES];
  bit                         auto_restart = 1'b1;
  lane_blk_t                  sent_q              [    LANES] [$];

  function automatic block_t marker_chunk(input int unsigned entry);
    logic [BLOCK_W-1:0] c;
    c[23:0]  = table_m[entry];
    c[31:24] = 8'($urandom);
    c[55:32] = ~table_m[entry];
    c[63:56] = 8'($urandom);
    c[65:64] = 2'($urandom);
    return block_t'(c);
  endfunction

  function automatic block_t random_chunk();
    return block_t'({2'($urandom), $urandom, $urandom});
  endfunction

  // FEC lane named by a chunk, -1 for none
  function automatic int chunk_entry(input block_t b);
    logic [BLOCK_W-1:0] c;
    c = b;
    for (int e = 0; e < FEC_LANES; e++) begin
      if (c[23:0] == table_m[e] && c[55:32] == ~table_m[e]) begin
        return e;
      end
    end
    return -1;
  endfunction

  function automatic bit at_marker(input int l);
    return ((chunk_num[l] + SPACING - skew[l]) % SPACING) == MARKER_BASE;
  endfunction

  // ==========================================================================
  // Expected state, from the stimulus
  // ==========================================================================

  bit                          m_locked            [LANES];
  int                          m_lane              [LANES];
  bit                          m_cand              [LANES];
  int                          m_cand_lane         [LANES];
  bit                          m_early             [LANES];
  bit                          m_early_was         [LANES];
  int unsigned                 m_pos               [LANES];
  int unsigned                 m_miss              [LANES];

  int unsigned                 errors = 0;
  int unsigned                 mismatch_count = 0;
  int unsigned                 seen_count = 0;
  int unsigned                 drop_count = 0;
  int unsigned                 fast_count = 0;
  int unsigned                 early_count = 0;
  int unsigned                 second_count = 0;

  logic        [PCS_LANES-1:0] held_seen;
  logic        [PCS_LANES-1:0] held_seen2;
  bit                          round_open_last = 0;

  `include "tb_marker_lock_common.svh"

  task automatic model_clear(input int l);
    m_locked[l] = 0;
    m_cand[l]   = 0;
    m_early[l]  = 0;
    m_miss[l]   = 0;
  endtask

  task automatic check_output(input int l);
    lane_blk_t e;
    int        hit;
    bit        own;
    bit        due;
    bit        free;
    bit        exp_marker;
    bit        exp_seen;
    bit        exp_mismatch;
    bit        exp_drop;
    bit        found;

    pop_sent(l, "chunk", e, found);
    if (!found) begin
      return;
    end

    hit            = chunk_entry(e.blk);
    own            = m_locked[l] && (hit == m_lane[l]);
    due            = (m_locked[l] || m_cand[l]) && (m_pos[l] + 1 == SPACING);
    free           = (hit >= 0) && !held_seen2[hit];
    exp_marker     = m_locked[l] ? due : (hit >= 0);
    exp_seen       = m_locked[l] && due;
    exp_mismatch   = exp_seen && !own;
    exp_drop       = 1'b0;
    m_early_was[l] = m_early[l];

    if (blk_lock[l][0]) begin
      if (m_locked[l]) begin
        if (due) begin
          m_pos[l] = 0;
          if (own) begin
            m_miss[l] = 0;
          end else begin
            m_miss[l]++;
            if (m_miss[l] == 4) begin
              model_clear(l);
              exp_drop = 1'b1;
            end
          end
        end else begin
          m_pos[l]++;
        end
      end else if (hit >= 0) begin
        m_pos[l] = 0;
        if (m_cand[l] && due && (hit == m_cand_lane[l])) begin
          m_locked[l] = 1;
          m_lane[l]   = hit;
          m_cand[l]   = 0;
          m_early[l]  = 0;
          m_miss[l]   = 0;
          second_count++;
        end else if (free && round_open_last) begin
          m_locked[l] = 1;
          m_lane[l]   = hit;
          m_cand[l]   = 0;
          m_early[l]  = 0;
          m_miss[l]   = 0;
          fast_count++;
        end else begin
          m_cand[l]      = 1;
          m_cand_lane[l] = hit;
          m_early[l]     = free;
        end
      end else begin
        if (m_cand[l] && due) begin
          m_cand[l] = 0;
          exp_drop  = 1'b1;
        end
        if (m_early[l] && (m_pos[l] == EARLY_CHUNKS - 1)) begin
          m_early[l] = 0;
        end
        m_pos[l]++;
      end
    end

    if (out_blk[l].marker != exp_marker) begin
      fail($sformatf("lane %0d: marker flag %0b, expected %0b", l, out_blk[l].marker, exp_marker));
    end
    if (mismatch[l] != SLOTS'(exp_mismatch)) begin
      fail($sformatf("lane %0d: mismatch %b, expected %0b", l, mismatch[l], exp_mismatch));
    end
    if (marker_seen[l] != exp_seen) begin
      fail($sformatf("lane %0d: marker_seen %0b, expected %0b", l, marker_seen[l], exp_seen));
    end
    if (drop[l] != exp_drop) begin
      fail($sformatf("lane %0d: drop %0b, expected %0b", l, drop[l], exp_drop));
    end
    mismatch_count += int'(exp_mismatch);
    seen_count += int'(exp_seen);
    drop_count += int'(exp_drop);
  endtask

  task automatic check_state();
    for (int l = 0; l < LANES; l++) begin
      // an early candidate locks when the round window opens
      if (!m_locked[l] && (m_early[l] || m_early_was[l]) && map[l].locked[0]) begin
        m_locked[l] = 1;
        m_lane[l]   = m_cand_lane[l];
        m_cand[l]   = 0;
        m_early[l]  = 0;
        m_miss[l]   = 0;
        early_count++;
      end
      m_early_was[l] = 0;
      if (map[l].locked[0] != m_locked[l]) begin
        fail($sformatf("lane %0d: locked %0b, expected %0b", l, map[l].locked[0], m_locked[l]));
        m_locked[l] = map[l].locked[0];
      end
      if (map[l].locked[SLOTS-1:1] != '0) begin
        fail($sformatf("lane %0d: slots %b locked in RS-FEC mode", l, map[l].locked));
      end
      if (m_locked[l] && (map[l].lane[0] != PCS_W'(m_lane[l]))) begin
        fail($sformatf("lane %0d: FEC lane %0d, expected %0d", l, map[l].lane[0], m_lane[l]));
      end
      if (held[l] != (m_locked[l] ? PCS_LANES'(1) << m_lane[l] : '0)) begin
        fail($sformatf("lane %0d: held %h", l, held[l]));
      end
    end
  endtask

  // ==========================================================================
  // Driver and monitor
  // ==========================================================================

  bit          traffic_on = 0;
  bit          reset_req = 1;
  int unsigned cycle = 0;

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
        end else if (mismatch[l] != '0 || marker_seen[l] || drop[l]) begin
          fail($sformatf("lane %0d: event without a chunk", l));
        end
        if (!blk_lock[l][0]) begin
          model_clear(l);
        end
        // the port restarts the front end's search on a drop
        if (drop[l] && auto_restart) begin
          lane_down[l]    = 1'b1;
          release_wait[l] = 1'b1;
          misaligned[l]   = 1'b0;
        end
      end
      check_state();
    end else begin
      for (int l = 0; l < LANES; l++) begin
        model_clear(l);
        sent_q[l].delete();
      end
    end

    // round window and held lanes as the next edges see them
    round_open_last = round_open;
    held_seen2      = held_seen;
    held_seen       = port_held;

    rst_n           = !reset_req;
    in_valid        = '0;
    if (traffic_on && ($urandom_range(0, 99) < VALID_PCT)) begin
      for (int l = 0; l < LANES; l++) begin
        lane_blk_t b;
        bit        is_marker;
        is_marker = at_marker(l);

        // a front end that searched again starts at a marker chunk
        if (release_wait[l] && is_marker) begin
          lane_down[l]    = 1'b0;
          release_wait[l] = 1'b0;
        end

        b.slot        = '0;
        b.tag.cycle   = CYCLE_W'(chunk_num[l]);
        b.tag.bit_ofs = BITOFS_W'(l);
        if (fake_first[l] && !lane_down[l]) begin
          b.blk         = marker_chunk(fec_of[l]);
          fake_first[l] = 1'b0;
        end else if (is_marker && !misaligned[l]) begin
          b.blk = marker_chunk(fec_of[l]);
          if (corrupt_left[l] != 0) begin
            b.blk.payload[5] = !b.blk.payload[5];
            corrupt_left[l]--;
          end
        end else begin
          b.blk = random_chunk();
        end
        chunk_num[l]++;
        drive_block(l, b);
      end
    end
    for (int l = 0; l < LANES; l++) begin
      blk_lock[l] = lane_down[l] ? '0 : SLOTS'(1);
    end
  end

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  task automatic run_chunks(input int unsigned chunks);
    int unsigned start_num;
    start_num = chunk_num[0];
    while (chunk_num[0] < start_num + chunks) begin
      @(negedge clk);
    end
  endtask

  task automatic expect_all_locked(input string when);
    for (int l = 0; l < LANES; l++) begin
      if (!map[l].locked[0] || map[l].lane[0] != PCS_W'(fec_of[l])) begin
        fail($sformatf(
             "%s: lane %0d locked %0b to %0d, expected %0d",
             when,
             l,
             map[l].locked[0],
             map[l].lane[0],
             fec_of[l]
             ));
      end
    end
    if (port_held != PCS_LANES'(4'hf)) begin
      fail($sformatf("%s: port_held %h", when, port_held));
    end
  endtask

  task automatic expect_counts(input string when, input int unsigned mismatches,
                               input int unsigned drops);
    if (mismatch_count != mismatches || drop_count != drops) begin
      fail($sformatf(
           "%s: %0d mismatches and %0d drops, expected %0d and %0d",
           when,
           mismatch_count,
           drop_count,
           mismatches,
           drops
           ));
    end
  endtask

  // wait for the middle of lane l's marker spacing
  task automatic mid_spacing(input int l);
    while (((chunk_num[l] + SPACING - skew[l]) % SPACING) != MARKER_BASE + SPACING / 2) begin
      @(negedge clk);
    end
  endtask

  // stop traffic and change the mode, and expect every slot cleared
  task automatic change_mode(input logic mode);
    traffic_on = 0;
    repeat (LATENCY + 1) @(negedge clk);
    @(posedge clk);
    #0.1;
    fec_mode = mode;
    restart  = 1'b1;
    @(posedge clk);
    #0.1;
    restart = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      model_clear(l);
    end
    repeat (10) @(negedge clk);
  endtask

  task automatic new_lane_map();
    int unsigned perm[FEC_LANES];
    for (int e = 0; e < FEC_LANES; e++) begin
      perm[e] = e;
    end
    perm.shuffle();
    for (int l = 0; l < LANES; l++) begin
      fec_of[l] = perm[l];
      skew[l]   = LEAD + $urandom_range(0, 40);
    end
  endtask

  int unsigned latest;
  int unsigned leading;
  int          names   [FEC_LANES];

  initial begin
    rst_n = 1'b0;
    read_seed();

    // distinct table values, entries 0 to 3 carry the FEC lanes
    make_table();
    for (int l = 0; l < LANES; l++) begin
      chunk_num[l]    = 0;
      corrupt_left[l] = 0;
      lane_down[l]    = 0;
      release_wait[l] = 0;
      misaligned[l]   = 0;
      fake_first[l]   = 0;
      m_pos[l]        = 0;
      m_early_was[l]  = 0;
      model_clear(l);
    end
    foreach (names[e]) begin
      names[e] = 0;
    end
    new_lane_map();
    leading             = 0;
    latest              = 3;
    skew[leading]       = 0;
    skew[latest]        = LEAD + 50;

    interval            = INTERVAL_W'(INTERVAL);
    for (int k = 0; k < PCS_LANES; k++) begin
      marker_cfg.table_m[k] = table_m[k];
    end
    fec_mode   = 1'b1;
    restart    = 1'b0;
    in_valid   = '0;
    in_blk     = '0;
    blk_lock   = '0;
    held_seen  = '0;
    held_seen2 = '0;

    repeat (5) @(negedge clk);
    reset_req  = 0;
    traffic_on = 1;

    // initial lock, confirmed by the second marker
    run_chunks(3 * SPACING);
    expect_all_locked("initial lock");
    if (second_count != LANES || fast_count != 0) begin
      fail($sformatf("initial lock: %0d by a second marker, %0d fast", second_count, fast_count));
    end
    for (int l = 0; l < LANES; l++) begin
      names[fec_of[l]]++;
    end

    // one corrupted marker
    corrupt_left[1] = 1;
    run_chunks(2 * SPACING);
    expect_all_locked("single mismatch");
    expect_counts("single mismatch", 1, 0);

    // four in a row drop lock, and the restarted lane relocks at once
    corrupt_left[latest] = 4;
    run_chunks(6 * SPACING);
    expect_all_locked("relock after four mismatches");
    expect_counts("four mismatches", 5, 1);

    // a lane slipped by a few bits shows no marker until it searches again
    mid_spacing(2);
    misaligned[2] = 1'b1;
    run_chunks(6 * SPACING);
    expect_all_locked("relock after a slip");
    expect_counts("slip", 9, 2);

    // signal loss for 1,000 PCS blocks on the latest lane
    mid_spacing(latest);
    lane_down[latest] = 1'b1;
    run_chunks(FAULT_LEN);
    release_wait[latest] = 1'b1;
    run_chunks(SPACING + 60);
    expect_all_locked("relock after signal loss");

    // the leading lane returns ahead of the round window
    mid_spacing(leading);
    lane_down[leading] = 1'b1;
    run_chunks(FAULT_LEN);
    release_wait[leading] = 1'b1;
    run_chunks(SPACING + 60);
    expect_all_locked("relock of the leading lane");
    if (early_count == 0) begin
      fail("no relock on a marker ahead of the round window");
    end
    if (fast_count + early_count != 4) begin
      fail($sformatf("%0d fast and %0d early relocks, expected 4", fast_count, early_count));
    end

    // a front end locked on a false marker loses the candidate and searches
    // again
    mid_spacing(1);
    lane_down[1] = 1'b1;
    run_chunks(40);
    lane_down[1]  = 1'b0;
    fake_first[1] = 1'b1;
    misaligned[1] = 1'b1;
    run_chunks(3 * SPACING);
    expect_all_locked("relock after a false marker");
    expect_counts("false marker", 9, 3);

    // PCS mode and back, with a new lane map and a reset in between
    for (int i = 0; i < 3; i++) begin
      change_mode(1'b0);
      for (int l = 0; l < LANES; l++) begin
        if (map[l].locked != '0 || held[l] != '0) begin
          fail($sformatf("PCS mode: lane %0d still locked", l));
        end
      end
      new_lane_map();
      if (i == 1) begin
        reset_req = 1;
        repeat (3) @(negedge clk);
        reset_req = 0;
      end
      change_mode(1'b1);
      traffic_on   = 1;
      second_count = 0;
      run_chunks(3 * SPACING);
      expect_all_locked($sformatf("lock after mode change %0d", i));
      if (second_count != LANES) begin
        fail($sformatf("mode change %0d: %0d locks by a second marker", i, second_count));
      end
      for (int l = 0; l < LANES; l++) begin
        names[fec_of[l]]++;
      end
    end

    $display("mismatches %0d, markers seen %0d, drops %0d, fast relocks %0d, early %0d",
             mismatch_count, seen_count, drop_count, fast_count, early_count);
    $display("locks per FEC lane name %0d %0d %0d %0d", names[0], names[1], names[2], names[3]);
    end_test();
  end

endmodule
