// ============================================================================
// mtsu_tb_axis_sink.sv : frame stream sink with backpressure
// ============================================================================

`timescale 1ns / 1fs

module mtsu_tb_axis_sink
  import mtsu_pkg::*;
  import mtsu_tb_pkg::*;
#(
  parameter int PORT = 0
) (
  input  logic      clk,
  input  logic      rst_n,
  input  axis_req_t req,
  output axis_rsp_t rsp
);

  beat_t          beats[$];
  int unsigned    cycle;
  int unsigned    beat_count;
  int unsigned    valid_cycles;
  int unsigned    rises_after_release;
  bit             seen_reset = 1'b0;
  axis_req_t      held;
  logic           held_valid;

  initial begin
    rsp.tready = 1'b0;
    held_valid = 1'b0;
    cycle = 0;
  end

  // ready pattern
  function automatic logic next_ready(int unsigned n);
    case (ready_mode[PORT])
      READY_RANDOM: return ($urandom_range(0, 3) != 0);
      READY_ONE_IN_FOUR: return (n % 4 != 3);
      READY_HOLD_LOW: return 1'b0;
      default: return 1'b1;
    endcase
  endfunction

  // Beats are taken mid-cycle, where TVALID and TREADY are settled, and
  // complete at the following rising edge.
  // The design is in a known state only after a rising edge in reset.
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      seen_reset = 1'b1;
      rises_after_release = 0;
    end else if (rises_after_release < 2) begin
      rises_after_release++;
    end
  end

  always @(negedge clk) begin
    if (seen_reset && req.tvalid !== 1'b1 && req.tlast !== 1'b0) begin
      tb_error($sformatf("port %0d: TLAST %b while TVALID is %b", PORT, req.tlast, req.tvalid));
    end

    if (!seen_reset) begin
      // nothing to check before the first reset
    end else if (!rst_n) begin
      beats.delete();
      held_valid = 1'b0;
      if (req.tvalid === 1'b1) begin
        tb_error($sformatf("port %0d: TVALID high in reset", PORT));
      end
    end else begin
      if (req.tvalid === 1'b1 && rises_after_release < 2) begin
        tb_error($sformatf("port %0d: TVALID high before the second rising edge after reset",
                           PORT));
      end

      // TVALID and payload held while TREADY is low
      if (held_valid && (req.tvalid !== 1'b1 || req.tdata !== held.tdata ||
                         req.tkeep !== held.tkeep || req.tlast !== held.tlast ||
                         req.tuser !== held.tuser)) begin
        tb_error($sformatf("port %0d: beat changed while TREADY was low", PORT));
      end
      held_valid = (req.tvalid === 1'b1) && !rsp.tready;
      held = req;

      // handshake
      if (req.tvalid === 1'b1) begin
        valid_cycles++;
      end
      if (req.tvalid === 1'b1 && rsp.tready) begin
        beat_t b;
        b.tdata = req.tdata;
        b.tkeep = req.tkeep;
        b.tlast = req.tlast;
        b.tuser = req.tuser;
        beats.push_back(b);
        beat_count++;
        if (req.tlast) begin
          scoreboards[PORT].check_frame(beats);
          beats.delete();
        end
      end
    end
  end

  always @(posedge clk) begin
    cycle++;
    rsp.tready <= rst_n && next_ready(cycle);
  end

endmodule
