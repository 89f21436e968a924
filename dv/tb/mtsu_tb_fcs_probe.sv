// ============================================================================
// mtsu_tb_fcs_probe.sv : frame check port monitor
// ============================================================================

`timescale 1ns / 1fs

module mtsu_tb_fcs_probe
  import mtsu_pkg::*;
  import mtsu_tb_pkg::*;
(
  input logic                   clk,
  input logic                   rst_n,
  input logic                   beat_valid,
  input logic [AXIS_DATA_W-1:0] beat_data,
  input logic                   end_valid,
  input logic [FCS_BYTES_W-1:0] end_bytes,
  input logic                   done_valid,
  input logic                   done_fail
);

  localparam int BEAT_BYTES = AXIS_DATA_W / 8;

  typedef struct {
    longint unsigned due;
    bit              fail;
  } pending_t;

  longint unsigned cycle = 0;
  int              open_crc = mtsu_tb_pkg::FCS_INIT;
  int              open_bytes = 0;
  pending_t        pending[$];

  // cover counts
  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      if (done_valid === 1'b1 && done_fail === 1'b0) begin
        fcs_unit_pass++;
      end
      if (done_valid === 1'b1 && done_fail === 1'b1) begin
        fcs_unit_fail++;
      end
      if (end_valid === 1'b1 && beat_valid === 1'b0) begin
        fcs_unit_empty_end++;
      end
    end
  end

  // Each end is predicted from the model's CRC of the bytes given to the
  // unit, and its result must follow FCS_CHECK_CYCLES later. A reset of the
  // unit discards every end still inside it.
  function automatic void take_result();
    pending_t head;

    if (pending.size() == 0) begin
      tb_error("frame check result with no frame end inside the check");
      return;
    end
    head = pending.pop_front();
    fcs_probe_inside--;
    if (head.fail) begin
      fcs_probe_inside_fail--;
    end
    if (head.due != cycle) begin
      tb_error($sformatf("frame check result %0d cycles after its end, not %0d",
                         longint'(cycle) - longint'(head.due) + FCS_CHECK_CYCLES,
                         FCS_CHECK_CYCLES));
    end
    if (done_fail !== head.fail) begin
      tb_error($sformatf("frame check result fail %b, the model's CRC gives %b", done_fail,
                         head.fail));
    end
    if (head.fail) begin
      fcs_probe_fails++;
    end
  endfunction

  function automatic void take_input();
    int bytes = 0;
    bit fail;

    if (beat_valid === 1'b1) begin
      bytes = (end_valid === 1'b1) ? int'(end_bytes) : BEAT_BYTES;
    end
    for (int q = 0; q < (bytes + 7) / 8; q++) begin
      open_crc = mtsu_model_fcs_word(open_crc, longint'(beat_data[64*q+:64]),
                                     (bytes - 8 * q < 8) ? bytes - 8 * q : 8);
    end
    open_bytes += bytes;
    if (end_valid !== 1'b1) begin
      return;
    end
    fail = (mtsu_model_fcs_pass(open_crc, open_bytes) == 0);
    pending.push_back('{due: cycle + FCS_CHECK_CYCLES, fail: fail});
    fcs_probe_inside++;
    if (fail) begin
      fcs_probe_inside_fail++;
    end
    fcs_probe_ends++;
    fcs_probe_last_fail = fail;
    open_crc = mtsu_tb_pkg::FCS_INIT;
    open_bytes = 0;
  endfunction

  always @(negedge clk) begin
    cycle++;
    if (rst_n !== 1'b1 || !fcs_probe_on) begin
      pending.delete();
      fcs_probe_inside = 0;
      fcs_probe_inside_fail = 0;
      open_crc = mtsu_tb_pkg::FCS_INIT;
      open_bytes = 0;
    end else begin
      if (done_valid === 1'b1) begin
        take_result();
      end
      if ($isunknown({beat_valid, end_valid})) begin
        tb_error("frame check input valid unknown");
      end else if (beat_valid || end_valid) begin
        take_input();
      end
    end
  end

endmodule
