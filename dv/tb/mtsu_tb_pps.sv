// ============================================================================
// mtsu_tb_pps.sv : PPS source, external converter and synchronizer model
// ============================================================================

`timescale 1ns / 1fs

module mtsu_tb_pps
  import mtsu_tb_pkg::*;
(
  output logic       pps_in,
  output logic [7:0] pps_code_in
);

  // ==========================================================================
  // Model imports
  // ==========================================================================

  import "DPI-C" function void mtsu_model_ref_tdc_ideal();
  import "DPI-C" function void mtsu_model_ref_tdc_dnl(input int seed, input real max_dnl,
                                                      input int missing);
  import "DPI-C" function int mtsu_model_ref_code_at(input real t_ns);
  import "DPI-C" function longint mtsu_model_ref_edge_after(input real t_ns);
  import "DPI-C" function real mtsu_model_ref_uniform();
  import "DPI-C" function void mtsu_model_ref_rise(input real t_ns);
  import "DPI-C" function void mtsu_model_ref_fall(input real t_ns);

  // ==========================================================================
  // Settings and records
  // ==========================================================================

  // Transitions are placed this far ahead of their true time, so that one
  // moved before a clock edge can still be scheduled.
  localparam real LEAD_NS = 0.2;

  real sync_window_ns = 0.030;
  bit  code_garbage = 1'b1;

  int  level = 0;
  real last_placed_ns = 0.0;
  int  code_generation = 0;
  real edges[$];
  int  moved_early = 0;
  int  moved_late = 0;

  initial begin
    pps_in = 1'b0;
    pps_code_in = '0;
  end

  // ==========================================================================
  // Converter and synchronizer settings
  // ==========================================================================

  function automatic void set_tdc_ideal();
    mtsu_model_ref_tdc_ideal();
  endfunction

  function automatic void set_tdc_dnl(input int seed, input real max_dnl_bins,
                                      input int missing_codes);
    mtsu_model_ref_tdc_dnl(seed, max_dnl_bins, missing_codes);
  endfunction

  function automatic void set_sync_window(input real window_ns);
    sync_window_ns = window_ns;
  endfunction

  // a random code between an edge and the settling of its own code
  function automatic void set_code_garbage(input bit on);
    code_garbage = on;
  endfunction

  // ==========================================================================
  // Records of true edges
  // ==========================================================================

  function automatic int edge_count();
    return edges.size();
  endfunction

  function automatic real edge_ns(input int index);
    return edges[index];
  endfunction

  function automatic real last_edge_ns();
    return (edges.size() != 0) ? edges[$] : -1.0;
  endfunction

  // ==========================================================================
  // Pulses
  // ==========================================================================

  // The true reference is high wherever at least one queued pulse is high,
  // so overlapping pulses merge into one and give one rising edge. A pulse
  // that starts exactly where another ends has no defined order, so tests
  // keep them apart. t_ns must lie at least LEAD_NS in the future.
  task automatic pulse(input real t_ns, input real width_ns);
    if (t_ns < $realtime + LEAD_NS) begin
      $fatal(1, "pps pulse at %.3f ns requested at %.3f ns", t_ns, $realtime);
    end
    transition(t_ns, 1'b1);
    transition(t_ns + width_ns, 1'b0);
  endtask

  // Where the true edge lies within the window of a core clock edge, the
  // transition on pps_in is placed at a random side of that clock edge, so
  // the first synchronizer flop resolves either way. Transitions keep their
  // order.
  function automatic real place(input real t_ns);
    real half = CORE_PERIOD_NS / 2.0;
    real clock_edge = $floor(t_ns / half + 0.5) * half;
    real placed = t_ns;

    if (t_ns - clock_edge < sync_window_ns && clock_edge - t_ns < sync_window_ns) begin
      real shift = 0.001 + mtsu_model_ref_uniform() * (sync_window_ns - 0.001);
      if (mtsu_model_ref_uniform() < 0.5) begin
        placed = clock_edge - shift;
        moved_early++;
      end else begin
        placed = clock_edge + shift;
        moved_late++;
      end
    end
    if (placed <= last_placed_ns) begin
      placed = last_placed_ns + 1e-6;
    end
    last_placed_ns = placed;
    return placed;
  endfunction

  task automatic transition(input real t_ns, input bit rise);
    fork
      begin
        real t = t_ns;
        bit  up = rise;
        bit  is_edge;
        real placed;

        #(t - LEAD_NS - $realtime);
        if (up) begin
          level++;
          is_edge = (level == 1);
        end else begin
          level--;
          is_edge = (level == 0);
        end
        // Sequential rather than a nested fork, whose captured variables
        // one simulator mishandles.
        if (is_edge) begin
          placed = place(t);
          if (placed <= t) begin
            #(placed - $realtime);
            pps_in = up;
            #(t - $realtime);
            true_transition(t, up);
          end else begin
            #(t - $realtime);
            true_transition(t, up);
            #(placed - $realtime);
            pps_in = up;
          end
        end
      end
    join_none
  endtask

  // ==========================================================================
  // Converter output
  // ==========================================================================

  task automatic true_transition(input real t_ns, input bit rise);
    if (rise) begin
      true_rise(t_ns);
    end else begin
      mtsu_model_ref_fall(t_ns);
    end
  endtask

  // The code settles at a random instant before the second rising core edge
  // after the true edge, and holds until the next true rising edge.
  task automatic true_rise(input real t_ns);
    int  code = mtsu_model_ref_code_at(t_ns);
    real second_edge = real'(mtsu_model_ref_edge_after(t_ns) + 1) * CORE_PERIOD_NS;
    real settle = t_ns + mtsu_model_ref_uniform() * (second_edge - 0.3 - t_ns);
    int  generation;

    edges.push_back(t_ns);
    mtsu_model_ref_rise(t_ns);
    code_generation++;
    generation = code_generation;
    if (code_garbage) begin
      pps_code_in = 8'(code + 1 + int'(mtsu_model_ref_uniform() * 254.0));
    end
    fork
      begin
        #(settle - $realtime);
        if (generation == code_generation) begin
          pps_code_in = 8'(code);
        end
      end
    join_none
  endtask

endmodule
