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

  import "DPI-C" function real mtsu_model_lane_edge(input int port, input int phys,
                                                    input longint c);

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic             clk_q;
    logic             valid_q;
    logic [SER_W-1:0] data_q;

    assign lane_clk[l]   = clk_q;
    assign lane_valid[l] = valid_q;
    assign lane_data[l]  = data_q;

    // Rising edges are placed at the absolute times that the model gives,
    // jitter and wander included, so rounding to the time precision never
    // accumulates. Each falling edge lies midway between two rising edges.
    initial begin
      real    t_rise;
      real    t_last;
      real    t_fall;
      longint c;
      int     valid;

      clk_q   = 1'b0;
      valid_q = 1'b0;
      data_q  = '0;

      // A two-state simulator clears a flop only on a falling reset edge,
      // and a reset from a synchronizer that starts at zero never falls. A
      // few edges inside the initial reset clear every lane flop by level.
      repeat (4) begin
        #1.25;
        clk_q = 1'b1;
        #1.25;
        clk_q = 1'b0;
      end

      wait (go);
      c = 0;

      // Edges that the model placed before go still take their words, so
      // word c keeps the wire time of edge c and no delay is negative.
      while (mtsu_model_lane_edge(PORT, l, c) <= $realtime) begin
        void'(mtsu_model_lane_word(PORT, l, valid));
        c++;
      end
      t_last = mtsu_model_lane_edge(PORT, l, c) - mtsu_model_lane_period(PORT);
      forever begin
        t_rise = mtsu_model_lane_edge(PORT, l, c);
        t_fall = (t_last + t_rise) / 2.0;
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
        t_last = t_rise;
        c++;
      end
    end
  end

endmodule
