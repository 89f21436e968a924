// ============================================================================
// tb_lane_rx_common.svh : helpers of the lane front end testbenches
// ============================================================================

// Included in the body of both testbench modules after the device under
// test, whose clocks, resets and random state it uses as they stand.

  task automatic fail(input string msg);
    $display("%0t ERROR: %s", $realtime, msg);
    $fatal(1, "test failed");
  endtask

  int core_cycles = 0;

  always @(posedge clk) begin
    core_cycles++;
    if (core_cycles > WATCHDOG) begin
      fail("watchdog expired");
    end
  end

  // ==========================================================================
  // Random numbers and codes
  // ==========================================================================

  // xorshift64* step of rng_q
  function automatic longint unsigned rand64();
    rng_q ^= rng_q >> 12;
    rng_q ^= rng_q << 25;
    rng_q ^= rng_q >> 27;
    return rng_q * 64'h2545_f491_4f6c_dd1d;
  endfunction

  function automatic int unsigned rand_below(input int unsigned n);
    longint unsigned r;
    r = rand64() >> 33;
    return int'(r % longint'(n));
  endfunction

  function automatic int gray_to_int(input logic [CYCLE_W-1:0] g);
    logic [CYCLE_W-1:0] b;
    b[CYCLE_W-1] = g[CYCLE_W-1];
    for (int i = CYCLE_W - 2; i >= 0; i--) begin
      b[i] = b[i+1] ^ g[i];
    end
    return int'(b);
  endfunction

  // ==========================================================================
  // Waits and resets
  // ==========================================================================

  task automatic core_cycles_wait(input int n);
    repeat (n) @(posedge clk);
    #(0.1);
  endtask

  task automatic lane_cycles_wait(input int n);
    repeat (n) @(posedge lane_clk);
    #(0.2);
  endtask

  // Both resets are asserted with an edge, so a random start state is
  // cleared, and released at random points. The lane reset is released
  // lane_delay after a lane clock edge.
  task automatic cycle_resets(input real lane_delay);
    rst_n      = 1'b0;
    lane_rst_n = 1'b0;
    #(1.0);
    fork
      begin
        lane_cycles_wait(3 + rand_below(20));
        if (lane_delay > 0.0) begin
          #(lane_delay);
        end
        lane_rst_n = 1'b1;
      end
      begin
        core_cycles_wait(5 + rand_below(30));
        rst_n = 1'b1;
      end
    join
  endtask
