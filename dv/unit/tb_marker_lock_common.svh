// ============================================================================
// tb_marker_lock_common.svh : helpers of the marker lock testbenches
// ============================================================================

// Included in the body of both testbench modules after their stream model
// and expected state, whose names it uses as they stand.

  task automatic fail(input string msg);
    $display("ERROR: %0t %s", $time, msg);
    errors++;
    if (errors > 10) begin
      $fatal(1, "too many errors");
    end
  endtask

  task automatic read_seed();
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
  endtask

  // distinct table values, the entry number in the top bits
  task automatic make_table();
    for (int k = 0; k < PCS_LANES; k++) begin
      table_m[k] = MARKER_W'({k[4:0], 19'($urandom)});
    end
  endtask

  // a block into the engine unless its lane is down, kept for the check
  task automatic drive_block(input int l, input lane_blk_t b);
    if (!lane_down[l]) begin
      in_valid[l] = 1'b1;
      in_blk[l]   = b;
      if (rst_n) begin
        sent_q[l].push_back(b);
      end
    end
  endtask

  // the oldest block sent on lane l, which the output must repeat
  task automatic pop_sent(input int l, input string unit, output lane_blk_t e, output bit found);
    found = (sent_q[l].size() != 0);
    if (!found) begin
      fail($sformatf("lane %0d: output without input", l));
      return;
    end
    e = sent_q[l].pop_front();
    if ((out_blk[l].slot != e.slot) || (out_blk[l].tag != e.tag) || (out_blk[l].blk != e.blk)) begin
      fail($sformatf("lane %0d: %s out of order", l, unit));
    end
  endtask

  task automatic end_test();
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  endtask
