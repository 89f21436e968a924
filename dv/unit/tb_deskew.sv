// ============================================================================
// tb_deskew.sv : unit testbench of the deskew buffers
// ============================================================================

`timescale 1ns / 1fs

module tb_deskew_env
  import mtsu_pkg::*;
#(
  parameter int DEPTH = 64,
  parameter int FEC   = 1
) (
  input  logic clk,
  output logic done
);

  localparam cfg_t CFG = '{
    ports:        1,
    deskew_depth: DEPTH,
    frame_words:  512,
    desc_depth:   256,
    fec:          FEC
  };

  // marker interval above twice the depth plus 8, at least 256
  localparam int INTERVAL  = (2 * DEPTH + 9 > 256) ? 2 * DEPTH + 16 : 256;
  localparam int BASE      = 10000;
  localparam int LIMIT     = DEPTH + FAULT_MARGIN;
  localparam int TOLERANCE = 2;

  // 20 blocks per 12.8 ns round at 575 MHz, per physical lane
  localparam real BLOCK_RATE = 5.0 / 7.36;
  localparam real CYCLES_PER_INTERVAL = 7.36 * INTERVAL;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                              rst_n;
  logic                              enable;
  logic                              fec_mode;
  logic                              restart;
  logic [INTERVAL_W-1:0]             interval;
  logic [LANES-1:0]                  in_valid;
  ml_blk_t [LANES-1:0]               in_blk;
  ml_map_t [LANES-1:0]               map;
  logic                              out_valid;
  logic                              out_ready;
  dsk_word_t                         out_word;
  logic                              row_valid;
  fec_row_t                          row;
  logic                              aligned;
  logic                              fault;
  logic                              perr;
  logic [PCS_LANES-1:0][DEPTH_W-1:0] skew;

  mtsu_deskew #(
    .CFG (CFG)
  ) u_dut (
    .clk       (clk),
    .rst_n     (rst_n),
    .enable    (enable),
    .fec_mode  (fec_mode),
    .restart   (restart),
    .interval  (interval),
    .in_valid  (in_valid),
    .in_blk    (in_blk),
    .map       (map),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_word  (out_word),
    .row_valid (row_valid),
    .row       (row),
    .aligned   (aligned),
    .fault     (fault),
    .perr      (perr),
    .skew      (skew)
  );

  // ==========================================================================
  // Transmit side model
  // ==========================================================================

  int  lane_at      [LANES][SLOTS];
  int  bank_of_lane [PCS_LANES];
  int  delay        [PCS_LANES];
  int  next_index   [PCS_LANES];
  int  next_slot    [LANES];
  real credit       [LANES];
  int  stall        [LANES];
  bit  mute         [LANES];
  bit  locked       [LANES][SLOTS];
  bit  relock       [LANES][SLOTS];
  int  relock_round [LANES][SLOTS];
  bit  jitter;
  bit  duplicate;

  // single events: marker flag inverted, marker content hit
  int  flag_lane    = -1;
  int  flag_index   = -1;
  int  hit_lane     = -1;
  int  hit_round    = -1;

  function automatic bit is_marker(input int index);
    return (index % INTERVAL) == 0;
  endfunction

  function automatic block_t make_block(input int lane, input int index);
    block_t blk;
    blk.hdr     = is_marker(index) ? HDR_CTRL : HDR_DATA;
    blk.payload = {8'(lane), 32'(index), 24'(index * 7 + lane * 13)};
    if (lane == hit_lane && index == hit_round) begin
      blk.payload[0] = ~blk.payload[0];
    end
    return blk;
  endfunction

  function automatic tag_t make_tag(input int lane, input int index);
    tag_t tag;
    tag.cycle   = 16'(index * 3 + lane);
    tag.bit_ofs = 6'(lane * 5 + index);
    return tag;
  endfunction

  // slot-to-lane map and skew profile
  task automatic setup_lanes();
    int order [$];
    random_order(PCS_LANES, order);
    for (int l = 0; l < LANES; l++) begin
      for (int s = 0; s < SLOTS; s++) begin
        lane_at[l][s]                 = order[l * SLOTS + s];
        bank_of_lane[order[l * SLOTS + s]] = l;
      end
    end
    // earliest lane on bank 0, latest on bank 1, so a stall of bank 1 widens the span
    for (int k = 0; k < PCS_LANES; k++) delay[k] = $urandom_range(DEPTH, 0);
    for (int s = 0; s < SLOTS; s++) begin
      delay[lane_at[0][s]] = $urandom_range(DEPTH / 4, 0);
    end
    delay[lane_at[0][0]] = 0;
    delay[lane_at[1][0]] = DEPTH;
    for (int k = 0; k < PCS_LANES; k++) next_index[k] = BASE - delay[k];
    for (int l = 0; l < LANES; l++) begin
      next_slot[l] = 0;
      credit[l]    = real'($urandom_range(999, 0)) / 1000.0;
      stall[l]     = 0;
      mute[l]      = 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        locked[l][s]       = 1'b1;
        relock[l][s]       = 1'b0;
        relock_round[l][s] = -1;
      end
    end
  endtask

  // one block per lane at most each cycle, slots in order
  always @(posedge clk) begin : p_gen
    bit      emit;
    ml_blk_t blk;
    int      slot;
    int      k;
    int      p;
    for (int l = 0; l < LANES; l++) begin
      emit = 1'b0;
      blk  = '0;
      credit[l] += BLOCK_RATE;
      if (credit[l] >= 1.0 && (!jitter || $urandom_range(7, 0) != 0)) begin
        credit[l] -= 1.0;
        if (stall[l] > 0) begin
          stall[l]--;
        end else begin
          slot = next_slot[l];
          k = lane_at[l][slot];
          p = next_index[k];
          next_index[k]++;
          next_slot[l] = (slot == SLOTS - 1) ? 0 : slot + 1;
          blk.slot   = SLOT_W'(slot);
          blk.marker = make_flag(k, p);
          blk.tag    = make_tag(k, p);
          blk.blk    = make_block(k, p);
          if (relock[l][slot] && is_marker(p) && !mute[l]) begin
            locked[l][slot]       = 1'b1;
            relock[l][slot]       = 1'b0;
            relock_round[l][slot] = p;
          end
          emit = !mute[l];
        end
      end
      in_valid[l] <= emit;
      in_blk[l]   <= blk;
      for (int s = 0; s < SLOTS; s++) begin
        map[l].locked[s] <= locked[l][s];
        map[l].lane[s]   <= PCS_W'(lane_at[l][s]);
        if (duplicate && l == LANES - 1 && s == SLOTS - 1) begin
          map[l].lane[s] <= PCS_W'(lane_at[l][0]);
        end
      end
    end
  end

  // ==========================================================================
  // Output backpressure
  // ==========================================================================

  int ready_low_pct = 10;

  always @(posedge clk) begin
    out_ready <= ($urandom_range(99, 0) >= ready_low_pct);
  end

  // ==========================================================================
  // Checker
  // ==========================================================================

  bit          expect_fault;
  bit          depth_check;
  int          fault_count;
  int          perr_count;
  int          rounds_ok;
  int          marker_rounds;
  int          first_round;
  int          align_count;
  bit          synced;
  int          expect_word;
  int          expect_round;
  int          entry_depth [PCS_LANES];
  bit          prev_valid;
  bit          prev_ready;
  dsk_word_t   prev_word;
  bit          prev_aligned;
  int          skew_check_at;
  int          skew_expect [PCS_LANES];
  int          cycle;

  task automatic check_block(input int word, input int pos, input dsk_blk_t got, input int index);
    int         lane = word * WORD_BLOCKS + pos;
    fec_chunk_t entry;

    // checked in the chunk layout, whose depth field is wider
    entry.blk   = got.blk;
    entry.tag   = got.tag;
    entry.phys  = got.phys;
    entry.depth = CDEPTH_W'(got.depth);
    entry.perr  = got.perr;
    check_entry("lane", "round", lane, index, entry, make_block(lane, index), make_tag(lane, index),
                bank_of_lane[lane]);
    entry_depth[lane] = int'(got.depth);
  endtask

  always @(posedge clk) begin : p_check
    int lane0;
    int index;
    cycle++;
    if (!rst_n) begin
      if (out_valid || aligned || fault) fail("output active in reset");
      synced      = 1'b0;
      expect_word = 0;
      prev_valid  = 1'b0;
    end else begin
      if (fault) begin
        fault_count++;
        if (!expect_fault) fail("unexpected port fault");
      end
      if (perr) perr_count++;
      if (aligned && !prev_aligned) align_count++;
      if (out_valid && !aligned) fail("out_valid while not aligned");
      if (row_valid) fail("row_valid in PCS mode");

      // held word
      if (prev_valid && !prev_ready && aligned && !fault) begin
        if (!out_valid) fail("out_valid dropped before out_ready");
        if (out_word !== prev_word) fail("word changed while held");
      end

      if (!aligned) begin
        synced      = 1'b0;
        expect_word = 0;
      end

      if (out_valid && out_ready) begin
        if (int'(out_word.word) != expect_word) begin
          fail($sformatf("word %0d expected %0d", out_word.word, expect_word));
        end
        if (!synced) begin
          lane0 = int'(out_word.blk[0].blk.payload[63:56]);
          index = int'(out_word.blk[0].blk.payload[55:24]);
          if (lane0 != 0 || !is_marker(index) || !out_word.marker) begin
            fail($sformatf("first round after alignment is lane %0d round %0d, not a marker round",
                           lane0, index));
          end
          synced       = 1'b1;
          expect_round = index;
          first_round  = index;
        end
        if (out_word.marker !== is_marker(expect_round)) begin
          fail($sformatf("round %0d marker flag %b", expect_round, out_word.marker));
        end
        for (int i = 0; i < WORD_BLOCKS; i++) begin
          check_block(expect_word, i, out_word.blk[i], expect_round);
        end
        if (expect_word == ROUND_WORDS - 1) begin
          if (depth_check) begin
            check_depths("lane", "round", expect_round);
          end
          if (is_marker(expect_round)) begin
            marker_rounds++;
            skew_check_at = depth_check ? cycle + 8 : 0;
          end
          rounds_ok++;
          expect_round++;
          expect_word = 0;
        end else begin
          expect_word++;
        end
      end

      check_skew("round");
    end
    prev_valid   = out_valid;
    prev_ready   = out_ready;
    prev_word    = out_word;
    prev_aligned = aligned && rst_n;
  end

  `include "tb_deskew_common.svh"

  // ==========================================================================
  // Sequence helpers
  // ==========================================================================

  // one-cycle restart, as the port raises it with a new mode or interval
  task automatic port_restart();
    restart = 1'b1;
    @(negedge clk);
    restart = 1'b0;
  endtask

  task automatic wait_rounds(input int n);
    wait_count(rounds_ok, n, 40, "rounds");
  endtask

  task automatic drop_lane(input int l);
    for (int s = 0; s < SLOTS; s++) begin
      locked[l][s] = 1'b0;
      relock[l][s] = 1'b0;
    end
  endtask

  task automatic relock_lane(input int l);
    for (int s = 0; s < SLOTS; s++) begin
      relock[l][s]       = 1'b1;
      relock_round[l][s] = -1;
    end
  endtask

  function automatic int last_relock_round(input int l);
    int r = -1;
    for (int s = 0; s < SLOTS; s++) begin
      if (relock_round[l][s] > r) r = relock_round[l][s];
    end
    return r;
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================

  localparam int INTERVAL_CYCLES = int'(CYCLES_PER_INTERVAL);

  initial begin
    int k;
    int p;
    int l;
    int faults_before;

    // reset edge ahead of the first clock edge, so no flop is sampled unset
    done         = 1'b0;
    rst_n        = 1'b1;
    #0.1;
    rst_n        = 1'b0;
    enable       = 1'b1;
    fec_mode     = 1'b0;
    restart      = 1'b0;
    interval     = INTERVAL_W'(INTERVAL);
    jitter       = 1'b1;
    duplicate    = 1'b0;
    expect_fault = 1'b0;
    depth_check  = 1'b0;
    cycle        = 0;
    setup_lanes();
    $display("depth %0d: interval %0d, skew span %0d, bank 1 lane %0d latest",
             DEPTH, INTERVAL, max_delay() - min_delay(), lane_at[1][0]);

    // reset with traffic running, then the first cycle out of it
    cycles(20);
    release_reset();

    // alignment at skew equal to the depth
    wait_aligned(3 * INTERVAL_CYCLES, "at skew equal to the depth");
    wait_rounds(3);
    depth_check = 1'b1;
    wait_rounds(2 * INTERVAL);
    if (marker_rounds < 2) fail("marker rounds missing");
    $display("depth %0d: %0d rounds aligned at skew %0d, no fault", DEPTH, rounds_ok,
             max_delay() - min_delay());

    // backpressure of one cycle in four
    ready_low_pct = 25;
    wait_rounds(INTERVAL);
    ready_low_pct = 10;

    // marker content hit by a line error, flags still agree
    k = lane_at[2][3];
    hit_lane  = k;
    hit_round = next_marker(INTERVAL);
    p = hit_round;
    while (expect_round <= p) cycles(1);
    wait_rounds(4);
    if (fault_count != 0) fail("fault on corrupted marker content");
    $display("depth %0d: marker content of lane %0d round %0d corrupted, no fault", DEPTH, k, p);

    // parity errors in a payload bit and in a parity bit
    inject_parity(expect_round, lane_at[0][0], lane_at[0][2], DEPTH + 6, 1);
    $display("depth %0d: parity errors marked", DEPTH);

    // marker flag missing on one lane
    expect_fault = 1'b1;
    flag_lane    = lane_at[3][1];
    flag_index   = next_marker(INTERVAL);
    wait_fault((INTERVAL + 2 * DEPTH + 30) * 8, "on disagreeing marker flags");
    if (aligned) fail("still aligned after a marker flag fault");
    cycles(2);
    if (fault_count != 1) fail("more than one fault for one marker round");
    wait_aligned(2 * INTERVAL_CYCLES, "after a marker flag fault");
    expect_fault = 1'b0;
    wait_rounds(8);
    if (first_round != flag_index + INTERVAL) fail("realigned on an unexpected round");

    // flag on a block that is no marker
    expect_fault = 1'b1;
    flag_lane    = lane_at[1][4];
    flag_index   = next_marker(INTERVAL) + 17;
    wait_fault((INTERVAL + 2 * DEPTH + 30) * 8, "on a flag outside the marker position");
    wait_aligned(2 * INTERVAL_CYCLES, "after a second marker flag fault");
    expect_fault = 1'b0;
    wait_rounds(8);
    $display("depth %0d: disagreeing marker flags fault and realign", DEPTH);

    // physical lane loses block and marker lock for 1000 blocks
    l = 2;
    expect_fault = 1'b1;
    drop_lane(l);
    mute[l] = 1'b1;
    wait_fault(20, "on loss of marker lock");
    cycles(int'(1000.0 / BLOCK_RATE));
    mute[l] = 1'b0;
    relock_lane(l);
    while (last_relock_round(l) < 0 || relock[l][0] || relock[l][1] || relock[l][2]
           || relock[l][3] || relock[l][4]) cycles(1);
    wait_aligned(INTERVAL_CYCLES / 2, "in the round of relock");
    expect_fault = 1'b0;
    wait_rounds(4);
    if (first_round != last_relock_round(l)) begin
      fail($sformatf("aligned on round %0d, lane relocked in round %0d", first_round,
                     last_relock_round(l)));
    end
    $display("depth %0d: lane loss faults, realigned in relock round %0d", DEPTH, first_round);

    // skew grows to depth + 5 while aligned
    expect_fault = 1'b1;
    depth_check  = 1'b0;
    stall[1] = 5 * SLOTS;
    for (int s = 0; s < SLOTS; s++) delay[lane_at[1][s]] += 5;
    wait_fault(20 * 16, "at skew of depth + 5");
    cycles(2 * INTERVAL_CYCLES);
    if (aligned) fail("aligned at skew of depth + 5");
    // the lane relocks with its skew back in range
    drop_lane(1);
    cycles(4);
    for (int s = 0; s < SLOTS; s++) begin
      next_index[lane_at[1][s]] += 5;
      delay[lane_at[1][s]] -= 5;
    end
    relock_lane(1);
    wait_aligned(2 * INTERVAL_CYCLES, "after skew returned to the depth");
    expect_fault = 1'b0;
    wait_rounds(INTERVAL / 2);
    depth_check = 1'b1;
    wait_rounds(INTERVAL);
    $display("depth %0d: skew of depth + 5 faults, realigned at skew %0d", DEPTH,
             max_delay() - min_delay());

    // port disabled and enabled again
    enable = 1'b0;
    cycles(4);
    if (aligned || out_valid) fail("active while disabled");
    cycles(INTERVAL_CYCLES);
    if (aligned) fail("aligned while disabled");
    // a duplicate lane number blocks alignment
    duplicate = 1'b1;
    enable    = 1'b1;
    cycles(2 * INTERVAL_CYCLES);
    if (aligned) fail("aligned with a duplicate lane number");
    duplicate = 1'b0;
    wait_aligned(2 * INTERVAL_CYCLES, "after enable");
    wait_rounds(8);

    // core reset in mid-traffic, marker lock restarting with it
    while (!(out_valid && !out_ready)) cycles(1);
    #0.2;
    rst_n = 1'b0;
    for (int i = 0; i < LANES; i++) drop_lane(i);
    #0.1;
    if (out_valid || aligned) fail("output active in reset");
    cycles(5);
    for (int i = 0; i < LANES; i++) relock_lane(i);
    release_reset();
    wait_aligned(3 * INTERVAL_CYCLES, "after core reset");
    wait_rounds(INTERVAL);

    // a build without RS-FEC ignores the mode
    faults_before = fault_count;
    if (FEC == 0) begin
      fec_mode = 1'b1;
      wait_rounds(2 * INTERVAL);
      if (!aligned || fault_count != faults_before) fail("mode change seen without RS-FEC");
      fec_mode = 1'b0;
      $display("depth %0d: mode ignored in a build without RS-FEC", DEPTH);
    end

    // An interval write restarts the port in PCS mode as well. The link
    // keeps its interval, so a second write puts the port's back.
    while (!(out_valid && out_ready)) cycles(1);
    interval = INTERVAL_W'(INTERVAL + 1);
    port_restart();
    for (int i = 0; i < LANES; i++) drop_lane(i);
    cycles(3);
    if (aligned || out_valid) fail("active after an interval restart");
    cycles(INTERVAL_CYCLES / 2);
    interval = INTERVAL_W'(INTERVAL);
    port_restart();
    cycles(2);
    for (int i = 0; i < LANES; i++) relock_lane(i);
    wait_aligned(3 * INTERVAL_CYCLES, "after the interval restarts");
    wait_rounds(INTERVAL);
    if (fault_count != faults_before) fail("fault on the interval restarts");
    $display("depth %0d: two interval restarts without fault, realigned", DEPTH);

    // RS-FEC mode and back under traffic, marker lock dropping every lock
    if (FEC != 0) begin
      while (!(out_valid && out_ready)) cycles(1);
      fec_mode = 1'b1;
      port_restart();
      for (int i = 0; i < LANES; i++) drop_lane(i);
      cycles(3);
      if (aligned || out_valid) fail("active after the change to RS-FEC mode");
      cycles(2 * INTERVAL_CYCLES);
      if (aligned || row_valid || fault_count != faults_before) begin
        fail("aligned or faulted in RS-FEC mode on PCS lanes");
      end
      fec_mode = 1'b0;
      port_restart();
      cycles(2);
      for (int i = 0; i < LANES; i++) relock_lane(i);
      wait_aligned(3 * INTERVAL_CYCLES, "after the change back to PCS mode");
      wait_rounds(INTERVAL);
      if (fault_count != faults_before) fail("fault on the mode changes");
      $display("depth %0d: PCS to RS-FEC mode and back without fault, realigned", DEPTH);
    end

    $display("depth %0d: %0d rounds checked, %0d port faults, all expected", DEPTH, rounds_ok,
             fault_count);
    done = 1'b1;
  end

endmodule

// ============================================================================
// Top: one environment per deskew depth
// ============================================================================

module tb_deskew;

  localparam real PERIOD = 1.0e3 / 575.0;
  localparam int  WATCHDOG = 400_000;

  logic       clk;
  logic [3:0] done;
  int         cycle;

  initial begin
    clk   = 1'b0;
    cycle = 0;
    forever #(PERIOD / 2.0) clk = ~clk;
  end

  tb_deskew_env #(
    .DEPTH (16)
  ) u_env_16 (
    .clk  (clk),
    .done (done[0])
  );

  tb_deskew_env #(
    .DEPTH (64)
  ) u_env_64 (
    .clk  (clk),
    .done (done[1])
  );

  tb_deskew_env #(
    .DEPTH (128)
  ) u_env_128 (
    .clk  (clk),
    .done (done[2])
  );

  tb_deskew_env #(
    .DEPTH (64),
    .FEC   (0)
  ) u_env_64_pcs_only (
    .clk  (clk),
    .done (done[3])
  );

  always @(posedge clk) begin
    cycle++;
    if (done === 4'b1111) begin
      $display("TEST PASSED");
      $finish;
    end
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: test hung after %0d cycles", cycle);
    end
  end

endmodule
