// ============================================================================
// tb_deskew_fec.sv : unit testbench of the deskew buffers in RS-FEC mode
// ============================================================================

`timescale 1ns / 1fs

module tb_deskew_fec_env
  import mtsu_pkg::*;
#(
  parameter int DEPTH = 64
) (
  input  logic clk,
  output logic done
);

  localparam cfg_t CFG = '{
    ports:        1,
    deskew_depth: DEPTH,
    frame_words:  512,
    desc_depth:   256,
    fec:          1
  };

  // marker interval above twice the depth plus 8, at least 256, a multiple of 4
  localparam int INTERVAL    = (2 * DEPTH + 9 > 256) ? 2 * DEPTH + 16 : 256;
  localparam int MARK_CHUNKS = INTERVAL * 5;
  localparam int CW_CHUNKS   = 20;
  localparam int BASE        = 20000;
  localparam int SPAN        = 5 * DEPTH;
  localparam int LIMIT       = 5 * DEPTH + 15;
  // A lane of the model falls up to about three chunks behind its rate after
  // a run of skipped cycles, and two lanes can lag in opposite directions.
  localparam int TOLERANCE   = 8;

  // one 2.56 ns chunk per physical lane at 575 MHz
  localparam real CHUNK_RATE = 1.0 / 1.472;
  localparam int  MARK_CYCLES = int'(1.472 * MARK_CHUNKS);

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                              rst_n;
  logic                              enable;
  logic                              fec_mode;
  logic                              mode_last = 1'b0;
  logic                              restart;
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
    .interval  (INTERVAL_W'(INTERVAL)),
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

  // the port's restart, one cycle with each new mode
  always @(posedge clk) mode_last <= fec_mode;
  assign restart = fec_mode != mode_last;

  // ==========================================================================
  // Transmit side model
  // ==========================================================================

  // chunk p of every FEC lane belongs to codeword p / 20 at row p % 20
  int  fec_at       [LANES];
  int  bank_of_fec  [FEC_LANES];
  int  delay        [FEC_LANES];
  int  next_index   [FEC_LANES];
  real credit       [LANES];
  int  stall        [LANES];
  bit  mute         [LANES];
  bit  locked       [LANES];
  bit  relock       [LANES];
  int  relock_at    [LANES];
  int  relock_index [LANES];
  bit  jitter;
  bit  duplicate;

  // single event: marker flag inverted
  int  flag_lane    = -1;
  int  flag_index   = -1;

  function automatic bit is_marker(input int index);
    return (index % MARK_CHUNKS) == 0;
  endfunction

  function automatic bit is_marker_cw(input int index);
    return ((index / CW_CHUNKS) % (INTERVAL / 4)) == 0;
  endfunction

  function automatic block_t make_chunk(input int lane, input int index);
    block_t blk;
    blk.hdr     = 2'(index + lane);
    blk.payload = {8'(lane), 32'(index), 24'(index * 11 + lane * 29)};
    return blk;
  endfunction

  function automatic tag_t make_tag(input int lane, input int index);
    tag_t tag;
    tag.cycle   = 16'(index * 5 + lane * 3);
    tag.bit_ofs = 6'(lane * 7 + index);
    return tag;
  endfunction

  // FEC lane assignment and skew profile
  task automatic setup_lanes();
    int order [$];
    random_order(FEC_LANES, order);
    for (int l = 0; l < LANES; l++) begin
      fec_at[l]              = order[l];
      bank_of_fec[order[l]]  = l;
    end
    // earliest FEC lane on bank 0, latest on bank 1, the others in between
    for (int l = 2; l < LANES; l++) delay[fec_at[l]] = $urandom_range(SPAN, 0);
    delay[fec_at[0]] = 0;
    delay[fec_at[1]] = SPAN;
    for (int x = 0; x < FEC_LANES; x++) next_index[x] = BASE - delay[x];
    for (int l = 0; l < LANES; l++) begin
      credit[l]       = real'($urandom_range(999, 0)) / 1000.0;
      stall[l]        = 0;
      mute[l]         = 1'b0;
      locked[l]       = 1'b0;
      relock[l]       = 1'b0;
      relock_at[l]    = 0;
      relock_index[l] = -1;
    end
  endtask

  // one chunk per lane at most each cycle
  always @(posedge clk) begin : p_gen
    bit      emit;
    ml_blk_t blk;
    int      x;
    int      p;
    for (int l = 0; l < LANES; l++) begin
      emit = 1'b0;
      blk  = '0;
      credit[l] += CHUNK_RATE;
      if (credit[l] >= 1.0 && (!jitter || $urandom_range(7, 0) != 0)) begin
        credit[l] -= 1.0;
        if (stall[l] > 0) begin
          stall[l]--;
        end else begin
          x = fec_at[l];
          p = next_index[x];
          next_index[x]++;
          blk.slot   = '0;
          blk.marker = make_flag(x, p);
          blk.tag    = make_tag(x, p);
          blk.blk    = make_chunk(x, p);
          // a lane locks on a marker chunk once its wait has passed
          if (relock[l] && is_marker(p) && !mute[l]) begin
            if (relock_at[l] > 0) begin
              relock_at[l]--;
            end else begin
              locked[l]       = 1'b1;
              relock[l]       = 1'b0;
              relock_index[l] = p;
            end
          end
          emit = !mute[l];
        end
      end
      in_valid[l]      <= emit;
      in_blk[l]        <= blk;
      map[l].locked    <= SLOTS'(locked[l]);
      map[l].lane      <= '0;
      map[l].lane[0]   <= PCS_W'(fec_at[l]);
      if (duplicate && l == LANES - 1) begin
        map[l].lane[0] <= PCS_W'(fec_at[0]);
      end
    end
  end

  // no backpressure in RS-FEC mode, and the word output stays idle
  always @(posedge clk) begin
    out_ready <= ($urandom_range(99, 0) >= 10);
  end

  // ==========================================================================
  // Checker
  // ==========================================================================

  bit     expect_fault;
  bit     depth_check;
  int     fault_count;
  int     perr_count;
  int     rows_ok;
  int     marker_cws;
  int     first_index;
  bit     synced;
  int     expect_index;
  int     entry_depth [FEC_LANES];
  bit     prev_aligned;
  int     mode_low;
  int     skew_check_at;
  int     skew_expect [FEC_LANES];
  int     cycle;

  task automatic check_chunk(input int x, input fec_chunk_t got, input int index);
    check_entry("FEC lane", "chunk", x, index, got, make_chunk(x, index), make_tag(x, index),
                bank_of_fec[x]);
    entry_depth[x] = int'(got.depth);
  endtask

  always @(posedge clk) begin : p_check
    int first;
    cycle++;
    if (!rst_n) begin
      if (row_valid || out_valid || aligned || fault) fail("output active in reset");
      synced = 1'b0;
    end else begin
      if (fault) begin
        fault_count++;
        if (!expect_fault) fail("unexpected port fault");
      end
      if (perr) perr_count++;
      if (out_valid) fail("out_valid in RS-FEC mode");
      if (row_valid && !aligned) fail("row_valid while not aligned");
      // a mode change takes two cycles to reach the reader
      mode_low = fec_mode ? 0 : mode_low + 1;
      if (row_valid && mode_low > 2) fail("row_valid in PCS mode");
      if (!aligned) synced = 1'b0;

      if (row_valid) begin
        if (!synced) begin
          first = int'(row.chunk[0].blk.payload[55:24]);
          if (!is_marker(first) || row.row != '0 || !row.am) begin
            fail($sformatf("first row after alignment is chunk %0d row %0d am %b, not row 0 of a marker codeword",
                           first, row.row, row.am));
          end
          synced       = 1'b1;
          expect_index = first;
          first_index  = first;
        end
        if (int'(row.row) != expect_index % CW_CHUNKS) begin
          fail($sformatf("chunk %0d row index %0d", expect_index, row.row));
        end
        if (row.am !== is_marker_cw(expect_index)) begin
          fail($sformatf("chunk %0d am %b", expect_index, row.am));
        end
        for (int x = 0; x < FEC_LANES; x++) begin
          check_chunk(x, row.chunk[x], expect_index);
        end
        if (depth_check) check_depths("FEC lane", "chunk", expect_index);
        if (is_marker(expect_index)) begin
          marker_cws++;
          skew_check_at = depth_check ? cycle + 8 : 0;
        end
        rows_ok++;
        expect_index++;
      end

      check_skew("codeword");
    end
    prev_aligned = aligned && rst_n;
  end

  `include "tb_deskew_common.svh"

  // ==========================================================================
  // Sequence helpers
  // ==========================================================================

  task automatic wait_rows(input int n);
    wait_count(rows_ok, n, 4, "rows");
  endtask

  // lanes lock in a random order, each after 0 to 2 of its own markers
  task automatic lock_all_random();
    for (int l = 0; l < LANES; l++) begin
      relock_at[l]    = $urandom_range(2, 0);
      relock_index[l] = -1;
      relock[l]       = 1'b1;
    end
  endtask

  function automatic bit all_locked();
    for (int l = 0; l < LANES; l++) begin
      if (!locked[l]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int last_lock_index();
    int r = -1;
    for (int l = 0; l < LANES; l++) begin
      if (relock_index[l] > r) r = relock_index[l];
    end
    return r;
  endfunction

  task automatic drop_all();
    for (int l = 0; l < LANES; l++) begin
      locked[l] = 1'b0;
      relock[l] = 1'b0;
    end
  endtask

  // alignment on the marker codeword in which the last lane locked
  task automatic expect_lock_alignment(input string what);
    while (!all_locked()) cycles(1);
    wait_aligned(MARK_CYCLES, what);
    wait_rows(4);
    if (first_index != last_lock_index()) begin
      fail($sformatf("%s: aligned on chunk %0d, last lane locked on chunk %0d", what, first_index,
                     last_lock_index()));
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    int l;
    int faults_before;

    // reset edge ahead of the first clock edge, so no flop is sampled unset
    done         = 1'b0;
    rst_n        = 1'b1;
    #0.1;
    rst_n        = 1'b0;
    enable       = 1'b1;
    fec_mode     = 1'b0;
    jitter       = 1'b1;
    duplicate    = 1'b0;
    expect_fault = 1'b0;
    depth_check  = 1'b0;
    cycle        = 0;
    setup_lanes();
    $display("depth %0d: interval %0d, skew span %0d chunks, FEC lanes on banks %0d %0d %0d %0d",
             DEPTH, INTERVAL, max_delay() - min_delay(), bank_of_fec[0], bank_of_fec[1],
             bank_of_fec[2], bank_of_fec[3]);

    // out of reset in PCS mode, with chunks arriving and no lock
    cycles(20);
    release_reset();
    cycles(MARK_CYCLES / 2);
    if (aligned) fail("aligned in PCS mode on FEC lanes");

    // RS-FEC mode, lanes locking in any order
    fec_mode = 1'b1;
    cycles(3);
    lock_all_random();
    expect_lock_alignment("after the change to RS-FEC mode");
    $display("depth %0d: PCS to RS-FEC mode, aligned on chunk %0d where the last lane locked",
             DEPTH, first_index);

    // skew at exactly the deskew depth
    wait_rows(CW_CHUNKS);
    depth_check = 1'b1;
    wait_rows(2 * MARK_CHUNKS);
    if (marker_cws < 2) fail("marker codewords missing");
    $display("depth %0d: %0d rows at skew %0d chunks, no fault", DEPTH, rows_ok,
             max_delay() - min_delay());

    // parity errors in a payload bit and in a tag bit
    inject_parity(expect_index, fec_at[0], fec_at[0], SPAN + 30, 7);
    $display("depth %0d: parity errors marked on their chunks", DEPTH);

    // marker flag missing on one lane
    expect_fault = 1'b1;
    flag_lane    = fec_at[3];
    flag_index   = next_marker(MARK_CHUNKS);
    wait_fault(2 * MARK_CYCLES, "on a missing marker flag");
    if (aligned) fail("still aligned after a marker flag fault");
    cycles(2);
    if (fault_count != 1) fail("more than one fault for one marker codeword");
    wait_aligned(2 * MARK_CYCLES, "after a marker flag fault");
    expect_fault = 1'b0;
    wait_rows(CW_CHUNKS);
    if (first_index != flag_index + MARK_CHUNKS) fail("realigned on an unexpected codeword");

    // marker flag on a chunk that is no marker
    expect_fault = 1'b1;
    flag_lane    = fec_at[2];
    flag_index   = next_marker(MARK_CHUNKS) + 2 * CW_CHUNKS + 7;
    wait_fault(2 * MARK_CYCLES, "on a flag outside the marker chunk");
    wait_aligned(2 * MARK_CYCLES, "after a second marker flag fault");
    expect_fault = 1'b0;
    wait_rows(CW_CHUNKS);
    flag_lane    = fec_at[1];
    flag_index   = next_marker(MARK_CHUNKS) + 5;
    expect_fault = 1'b1;
    wait_fault(2 * MARK_CYCLES, "on a flag in row 5 of a marker codeword");
    wait_aligned(2 * MARK_CYCLES, "after a third marker flag fault");
    expect_fault = 1'b0;
    wait_rows(CW_CHUNKS);
    flag_lane    = fec_at[0];
    flag_index   = next_marker(MARK_CHUNKS) + 3 * CW_CHUNKS;
    expect_fault = 1'b1;
    wait_fault(2 * MARK_CYCLES, "on a flag in row 0 of a codeword without markers");
    wait_aligned(2 * MARK_CYCLES, "after a fourth marker flag fault");
    expect_fault = 1'b0;
    wait_rows(CW_CHUNKS);
    $display("depth %0d: misplaced marker flags fault and realign", DEPTH);

    // skew grows to the depth plus five blocks while aligned
    expect_fault = 1'b1;
    depth_check  = 1'b0;
    stall[1] = 25;
    delay[fec_at[1]] += 25;
    wait_fault(25 * 4, "at skew of the depth plus five blocks");
    cycles(2 * MARK_CYCLES);
    if (aligned) fail("aligned at skew of the depth plus five blocks");
    // the lane relocks with its skew back at the depth
    locked[1] = 1'b0;
    cycles(4);
    next_index[fec_at[1]] += 25;
    delay[fec_at[1]] -= 25;
    relock_at[1] = 0;
    relock[1]    = 1'b1;
    while (!locked[1]) cycles(1);
    wait_aligned(2 * MARK_CYCLES, "after the skew returned to the depth");
    expect_fault = 1'b0;
    wait_rows(CW_CHUNKS);
    depth_check = 1'b1;
    wait_rows(MARK_CHUNKS);
    $display("depth %0d: skew of the depth plus 25 chunks faults, realigned at skew %0d", DEPTH,
             max_delay() - min_delay());

    // a lost lane faults, and the port realigns when it locks again
    l = 2;
    expect_fault = 1'b1;
    locked[l] = 1'b0;
    mute[l]   = 1'b1;
    wait_fault(20, "on loss of marker lock");
    cycles(1000);
    mute[l]         = 1'b0;
    relock_at[l]    = 0;
    relock_index[l] = -1;
    relock[l]       = 1'b1;
    while (!locked[l]) cycles(1);
    wait_aligned(MARK_CYCLES, "in the codeword of relock");
    expect_fault = 1'b0;
    wait_rows(4);
    if (first_index != relock_index[l]) begin
      fail($sformatf("aligned on chunk %0d, lane relocked on chunk %0d", first_index,
                     relock_index[l]));
    end

    // a duplicate FEC lane blocks alignment
    expect_fault = 1'b1;
    duplicate    = 1'b1;
    wait_fault(20, "on a duplicate FEC lane while aligned");
    cycles(2 * MARK_CYCLES);
    if (aligned) fail("aligned with a duplicate FEC lane");
    duplicate = 1'b0;
    wait_aligned(2 * MARK_CYCLES, "after the duplicate lane cleared");
    expect_fault = 1'b0;
    wait_rows(CW_CHUNKS);

    // port disabled and enabled again
    enable = 1'b0;
    cycles(4);
    if (aligned || row_valid) fail("active while disabled");
    cycles(MARK_CYCLES);
    if (aligned) fail("aligned while disabled");
    enable = 1'b1;
    wait_aligned(2 * MARK_CYCLES, "after enable");
    wait_rows(CW_CHUNKS);
    $display("depth %0d: disabled and realigned after enable", DEPTH);

    // RS-FEC to PCS mode while aligned: no fault, no rows
    faults_before = fault_count;
    while (!row_valid) cycles(1);
    fec_mode = 1'b0;
    drop_all();
    cycles(4);
    if (aligned || row_valid) fail("active after the change to PCS mode");
    cycles(2 * MARK_CYCLES);
    if (aligned || fault_count != faults_before) fail("aligned or faulted in PCS mode");

    // and back, lanes locking in a new order
    fec_mode = 1'b1;
    cycles(3);
    lock_all_random();
    expect_lock_alignment("after the change back to RS-FEC mode");
    wait_rows(MARK_CHUNKS);
    $display("depth %0d: RS-FEC to PCS mode and back without fault, aligned on chunk %0d", DEPTH,
             first_index);

    // core reset in mid-traffic
    #0.2;
    rst_n = 1'b0;
    drop_all();
    #0.1;
    if (row_valid || aligned) fail("output active in reset");
    cycles(5);
    @(posedge clk);
    #0.3;
    rst_n = 1'b1;
    lock_all_random();
    expect_lock_alignment("after core reset");
    wait_rows(MARK_CHUNKS);

    $display("depth %0d: %0d rows checked, %0d port faults, all expected, depth within %0d of skew",
             DEPTH, rows_ok, fault_count, worst_error);
    done = 1'b1;
  end

endmodule

// ============================================================================
// Top: one environment per deskew depth
// ============================================================================

module tb_deskew_fec;

  localparam real PERIOD = 1.0e3 / 575.0;
  localparam int  WATCHDOG = 400_000;

  logic       clk;
  logic [2:0] done;
  int         cycle;

  initial begin
    clk   = 1'b0;
    cycle = 0;
    forever #(PERIOD / 2.0) clk = ~clk;
  end

  tb_deskew_fec_env #(
    .DEPTH (16)
  ) u_env_16 (
    .clk  (clk),
    .done (done[0])
  );

  tb_deskew_fec_env #(
    .DEPTH (64)
  ) u_env_64 (
    .clk  (clk),
    .done (done[1])
  );

  tb_deskew_fec_env #(
    .DEPTH (128)
  ) u_env_128 (
    .clk  (clk),
    .done (done[2])
  );

  always @(posedge clk) begin
    cycle++;
    if (done === 3'b111) begin
      $display("TEST PASSED");
      $finish;
    end
    if (cycle > WATCHDOG) begin
      $fatal(1, "ERROR: watchdog, test hung after %0d cycles", cycle);
    end
  end

endmodule
