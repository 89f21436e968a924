// ============================================================================
// tb_deskew_common.svh : checks and helpers of the deskew testbenches
// ============================================================================

// Included in the body of both environment modules after their checker
// state, whose names it uses as they stand.

  // entry layout of the deskew banks
  localparam int ENTRY_PAYLOAD_BIT = HDR_W + 8;
  localparam int ENTRY_TAG_BIT     = BLOCK_W + 3;
  localparam int SKEW_MAX          = (1 << DEPTH_W) - 1;

  // parity flips, armed one at a time
  int perr_lane    [2] = '{-1, -1};
  int perr_index   [2] = '{-1, -1};
  int perr_bit     [2] = '{0, 0};
  int inject_armed     = -1;

  // largest depth error against the applied skew
  int worst_error;

  // ==========================================================================
  // Lane model helpers
  // ==========================================================================

  function automatic void random_order(input int count, output int order[$]);
    order = {};
    for (int k = 0; k < count; k++) order.push_back(k);
    for (int k = count - 1; k > 0; k--) begin
      int j = $urandom_range(k, 0);
      int t = order[k];
      order[k] = order[j];
      order[j] = t;
    end
  endfunction

  function automatic int max_delay();
    int m = 0;
    foreach (delay[k]) begin
      if (delay[k] > m) m = delay[k];
    end
    return m;
  endfunction

  function automatic int min_delay();
    int m = delay[0];
    foreach (delay[k]) begin
      if (delay[k] < m) m = delay[k];
    end
    return m;
  endfunction

  function automatic bit make_flag(input int lane, input int index);
    return is_marker(index) ^ (lane == flag_lane && index == flag_index);
  endfunction

  // next marker index not yet sent on any lane
  function automatic int next_marker(input int period);
    int lead = next_index[0];
    foreach (next_index[k]) begin
      if (next_index[k] > lead) lead = next_index[k];
    end
    return (lead / period + 1) * period;
  endfunction

  // ==========================================================================
  // Entry checks
  // ==========================================================================

  task automatic fail(input string msg);
    $fatal(1, "ERROR: depth %0d cycle %0d: %s", DEPTH, cycle, msg);
  endtask

  // injected parity error of an entry, -1 for none
  function automatic int perr_which(input int lane, input int index);
    for (int i = 0; i < 2; i++) begin
      if (perr_lane[i] == lane && perr_index[i] == index) return i;
    end
    return -1;
  endfunction

  // An entry with an injected parity error carries the flipped bit.
  task automatic check_entry(input string lane_name, input string index_name, input int lane,
                             input int index, input fec_chunk_t got, input block_t blk,
                             input tag_t tag, input int phys);
    int i    = perr_which(lane, index);
    bit hurt = (i >= 0);
    if (hurt && perr_bit[i] == ENTRY_PAYLOAD_BIT) blk.payload[8] = ~blk.payload[8];
    if (hurt && perr_bit[i] == ENTRY_TAG_BIT) tag[3] = ~tag[3];
    if (got.blk !== blk) begin
      fail($sformatf("%s %0d %s %0d block %h, expected %h", lane_name, lane, index_name, index,
                     got.blk, blk));
    end
    if (got.tag !== tag) begin
      fail($sformatf("%s %0d %s %0d tag %h, expected %h", lane_name, lane, index_name, index,
                     got.tag, tag));
    end
    if (int'(got.phys) != phys) begin
      fail($sformatf("%s %0d phys %0d, expected %0d", lane_name, lane, got.phys, phys));
    end
    if (got.perr !== hurt) begin
      fail($sformatf("%s %0d %s %0d perr %b, expected %b", lane_name, lane, index_name, index,
                     got.perr, hurt));
    end
    if (int'(got.depth) < 1 || int'(got.depth) > LIMIT) begin
      fail($sformatf("%s %0d depth %0d out of range", lane_name, lane, got.depth));
    end
  endtask

  // Depths relative to the shallowest lane must follow the applied skew. The
  // skew register saturates, so a marker sets the expected value clamped.
  task automatic check_depths(input string lane_name, input string index_name, input int index);
    int shallow = entry_depth[0];
    int late    = max_delay();
    foreach (entry_depth[k]) begin
      if (entry_depth[k] < shallow) shallow = entry_depth[k];
    end
    foreach (entry_depth[k]) begin
      int rel = entry_depth[k] - shallow;
      int exp = late - delay[k];
      if (rel - exp > worst_error) worst_error = rel - exp;
      if (exp - rel > worst_error) worst_error = exp - rel;
      if (rel < exp - TOLERANCE || rel > exp + TOLERANCE) begin
        fail($sformatf("%s %0d %s %0d depth %0d relative %0d, applied skew gives %0d", index_name,
                       index, lane_name, k, entry_depth[k], rel, exp));
      end
      if (is_marker(index)) skew_expect[k] = (rel > SKEW_MAX) ? SKEW_MAX : rel;
    end
  endtask

  // skew register eight cycles after the last marker round or codeword
  task automatic check_skew(input string unit);
    int want;
    if (skew_check_at != 0 && cycle == skew_check_at) begin
      for (int k = 0; k < PCS_LANES; k++) begin
        want = (k < $size(skew_expect)) ? skew_expect[k] : 0;
        if (int'(skew[k]) != want) begin
          fail($sformatf("skew[%0d] = %0d, marker %s depths give %0d (%0d %0d %0d %0d)", k,
                         skew[k], unit, want, skew_expect[0], skew_expect[1], skew_expect[2],
                         skew_expect[3]));
        end
      end
      skew_check_at = 0;
    end
  endtask

  // ==========================================================================
  // Parity injection through the bank model
  // ==========================================================================

  always @(posedge clk) begin : p_inject
    int i;
    int lane;
    int index;
    int addr;
    if (inject_armed >= 0 && u_dut.g_bank[0].u_ram.we) begin
      i     = inject_armed;
      lane  = int'(u_dut.g_bank[0].u_ram.wdata[HDR_W+56+:8]);
      index = int'(u_dut.g_bank[0].u_ram.wdata[HDR_W+24+:32]);
      if (lane == perr_lane[i] && index == perr_index[i]) begin
        addr = int'(u_dut.g_bank[0].u_ram.waddr);
        inject_armed = -1;
        @(negedge clk);
        u_dut.g_bank[0].u_ram.flip_bit(addr, perr_bit[i]);
      end
    end
  end

  // ==========================================================================
  // Waits and reset release
  // ==========================================================================

  task automatic cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_aligned(input int limit, input string what);
    int n = 0;
    while (!aligned) begin
      @(negedge clk);
      n++;
      if (n > limit) fail($sformatf("no alignment %s", what));
    end
  endtask

  // n more rounds or rows checked, within cycles_each cycles per unit
  task automatic wait_count(ref int count, input int n, input int cycles_each, input string what);
    int target = count + n;
    int guard  = 0;
    while (count < target) begin
      @(negedge clk);
      guard++;
      if (guard > n * cycles_each + 200) fail($sformatf("%s stopped", what));
    end
  endtask

  task automatic wait_fault(input int limit, input string what);
    int start = fault_count;
    int n     = 0;
    while (fault_count == start) begin
      @(negedge clk);
      n++;
      if (n > limit) fail($sformatf("no port fault %s", what));
    end
  endtask

  // Parity errors in a payload bit and in a tag bit of the entries ahead
  // and ahead + step indexes past the checker, both marked once.
  task automatic inject_parity(ref int current, input int lane_first, input int lane_second,
                               input int ahead, input int step);
    for (int i = 0; i < 2; i++) begin
      perr_lane[i]  = (i == 0) ? lane_first : lane_second;
      perr_index[i] = current + ahead + step * i;
      perr_bit[i]   = (i == 0) ? ENTRY_PAYLOAD_BIT : ENTRY_TAG_BIT;
      inject_armed  = i;
      while (inject_armed >= 0) cycles(1);
    end
    while (current <= perr_index[1]) cycles(1);
    cycles(4);
    if (perr_count != 2) fail($sformatf("%0d parity pulses for 2 injected errors", perr_count));
  endtask

  // reset released mid-cycle, outputs checked in the first cycle after it
  task automatic release_reset();
    @(posedge clk);
    #0.3;
    rst_n = 1'b1;
    @(posedge clk);
    #0.1;
    if (out_valid || row_valid || aligned || fault) begin
      fail("output active in the first cycle after reset");
    end
  endtask
