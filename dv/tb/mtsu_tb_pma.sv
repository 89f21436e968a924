// ============================================================================
// mtsu_tb_pma.sv : receive PMA driver for one port
// ============================================================================

`timescale 1ns / 1fs

module mtsu_tb_pma
  import mtsu_pkg::*;
  import mtsu_tb_pkg::*;
#(
  parameter int PORT = 0
) (
  input  logic                        go,
  input  logic [LANES-1:0]            stop,
  output logic [LANES-1:0]            lane_clk,
  output logic [LANES-1:0]            lane_valid,
  output logic [LANES-1:0][SER_W-1:0] lane_data
);

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic             clk_q;
    logic             valid_q;
    logic [SER_W-1:0] data_q;

    assign lane_clk[l]   = clk_q;
    assign lane_valid[l] = valid_q;
    assign lane_data[l]  = data_q;

    // Edges are placed from the lane's own phase and period at absolute
    // times, so rounding to the time precision never accumulates.
    initial begin
      real    period;
      real    phase;
      real    t_rise;
      real    t_fall;
      longint c;
      int     valid;

      clk_q   = 1'b0;
      valid_q = 1'b0;
      data_q  = '0;
      wait (go);
      period = mtsu_model_lane_period(PORT);
      phase  = mtsu_model_lane_phase(PORT, l);
      c      = 0;
      forever begin
        t_rise = phase + real'(c) * period;
        t_fall = t_rise - period / 2.0;
        if (t_fall > $realtime) begin
          #(t_fall - $realtime);
        end
        clk_q   = 1'b0;
        data_q  = mtsu_model_lane_word(PORT, l, valid);
        valid_q = valid[0];
        #(t_rise - $realtime);
        if (!stop[l]) begin
          clk_q = 1'b1;
        end
        c++;
      end
    end
  end

endmodule
