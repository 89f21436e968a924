// ============================================================================
// tb_ram.sv : unit testbench of the RAM wrapper
// ============================================================================

`timescale 1ns / 1ps

module tb_ram_case #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 64
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int BIT_W = (WIDTH > 1) ? $clog2(WIDTH) : 1;
  localparam int RANDOM_CYCLES = 6000;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;

  mtsu_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata)
  );

  // ==========================================================================
  // Reference and check
  // ==========================================================================

  logic [WIDTH-1:0] model       [DEPTH];
  bit               written     [DEPTH];
  bit               check_valid;
  logic [WIDTH-1:0] check_data;
  int               check_addr;
  int               checks;
  int               flips;

  initial begin
    check_valid = 1'b0;
    errors      = 0;
    checks      = 0;
    flips       = 0;
    for (int a = 0; a < DEPTH; a++) begin
      written[a] = 1'b0;
    end
  end

  // Read data is checked only in the cycle after a read of a written word
  // that no write met in the same cycle.
  always @(posedge clk) begin
    if (check_valid) begin
      checks++;
      if (rdata !== check_data) begin
        errors++;
        $display("ERROR: %0dx%0d word %0d read %h, expected %h", WIDTH, DEPTH, check_addr, rdata,
                 check_data);
      end
    end
    check_valid = re && written[raddr] && !(we && waddr == raddr);
    check_data  = model[raddr];
    check_addr  = int'(raddr);
    if (we) begin
      model[waddr]   = wdata;
      written[waddr] = 1'b1;
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int b = 0; b < WIDTH; b += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  task automatic idle();
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
  endtask

  // One bit of a written word is inverted through the parity hook, between
  // clock edges, and the reference follows it.
  task automatic flip_random();
    int addr;
    int bit_idx;
    addr    = $urandom_range(DEPTH - 1, 0);
    bit_idx = $urandom_range(WIDTH - 1, 0);
    if (written[addr]) begin
      u_ram.flip_bit(ADDR_W'(addr), BIT_W'(bit_idx));
      model[addr][bit_idx] = ~model[addr][bit_idx];
      flips++;
    end
  endtask

  initial begin
    done = 1'b0;
    idle();
    repeat (2) @(negedge clk);

    // every word written in order, then read back
    for (int a = 0; a < DEPTH; a++) begin
      we    = 1'b1;
      waddr = ADDR_W'(a);
      wdata = random_word();
      @(negedge clk);
    end
    we = 1'b0;
    for (int a = 0; a < DEPTH; a++) begin
      re    = 1'b1;
      raddr = ADDR_W'(a);
      @(negedge clk);
    end
    re = 1'b0;

    // random reads and writes, with flips
    for (int n = 0; n < RANDOM_CYCLES; n++) begin
      we    = ($urandom_range(1, 0) == 1);
      waddr = ADDR_W'($urandom_range(DEPTH - 1, 0));
      wdata = random_word();
      re    = ($urandom_range(1, 0) == 1);
      raddr = ADDR_W'($urandom_range(DEPTH - 1, 0));
      if ($urandom_range(31, 0) == 0) begin
        flip_random();
      end
      @(negedge clk);
    end
    idle();

    // every word read back once more
    for (int a = 0; a < DEPTH; a++) begin
      re    = 1'b1;
      raddr = ADDR_W'(a);
      @(negedge clk);
    end
    idle();
    repeat (2) @(negedge clk);

    if (checks < 2 * DEPTH || flips == 0) begin
      errors++;
      $display("ERROR: %0dx%0d only %0d reads checked and %0d flips", WIDTH, DEPTH, checks, flips);
    end
    $display("%0dx%0d: %0d reads checked, %0d flips", WIDTH, DEPTH, checks, flips);
    done = 1'b1;
  end

endmodule

module tb_ram;

  // flip-flops, each register-file size, tiles in depth with a partial last
  // row, and padded columns, up to the deepest deskew bank
  localparam int CASES = 10;
  localparam int CASE_WIDTH[CASES] = '{32, 50, 138, 90, 100, 99, 146, 264, 34, 99};
  localparam int CASE_DEPTH[CASES] = '{64, 64, 32, 60, 48, 360, 256, 512, 128, 680};

  logic             clk;
  logic [CASES-1:0] done;
  int               errors[CASES];
  int               total;

  initial begin
    clk = 1'b0;
    forever #0.87 clk = ~clk;
  end

  for (genvar i = 0; i < CASES; i++) begin : g_case
    tb_ram_case #(
        .WIDTH(CASE_WIDTH[i]),
        .DEPTH(CASE_DEPTH[i])
    ) u_case (
        .clk   (clk),
        .done  (done[i]),
        .errors(errors[i])
    );
  end

  initial begin
    wait (&done);
    total = 0;
    for (int i = 0; i < CASES; i++) begin
      total += errors[i];
    end
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("ERROR: %0d mismatches", total);
    end
    $finish;
  end

  initial begin
    #100000;
    $display("ERROR: timeout");
    $finish;
  end

endmodule
