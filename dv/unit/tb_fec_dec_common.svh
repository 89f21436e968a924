// ============================================================================
// tb_fec_dec_common.svh : helpers of the RS-FEC decoder testbenches
// ============================================================================

// Included in the body of both testbench modules after the error count,
// which it uses as it stands.

  task automatic read_seed();
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
  endtask

  // decoder enabled, in reset and without rows
  task automatic reset_inputs();
    rst_n          = 1'b0;
    clear          = 1'b0;
    fec_cfg        = '0;
    fec_cfg.enable = 1'b1;
    row_valid      = 1'b0;
    row            = '0;
  endtask

  task automatic end_test();
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("ERROR: %0d errors", errors);
    end
    $finish;
  endtask
