// ============================================================================
// mtsu_frame_fcs.sv : CRC-32 frame check of stored beats
// ============================================================================

module mtsu_frame_fcs
  import mtsu_pkg::*;
#(
    parameter type tag_t = logic
) (
    input logic clk,
    input logic rst_n,

    input logic                   beat_valid,
    input logic [AXIS_DATA_W-1:0] beat_data,

    input logic                   end_valid,
    input logic [FCS_BYTES_W-1:0] end_bytes,
    input tag_t                   end_tag,

    output logic done_valid,
    output tag_t done_tag,
    output logic done_fail
);

  // ==========================================================================
  // CRC matrices
  // ==========================================================================

  localparam int CRC_W = 32;
  localparam int BEAT_BYTES = AXIS_DATA_W / 8;
  localparam int SHORT_BYTES = 5;

  typedef logic [CRC_W-1:0] crc_t;
  typedef logic [CRC_W-1:0][CRC_W-1:0] step_rows_t;
  typedef logic [CRC_W-1:0][AXIS_DATA_W-1:0] term_rows_t;

  // one register step on a zero data bit, least significant bit first
  function automatic crc_t shift_zero(input crc_t crc);
    return (crc >> 1) ^ (crc[0] ? FCS_POLY : '0);
  endfunction

  // Each matrix is built at elaboration by running the bit-serial register
  // on unit vectors, so synthesis sees constant rows and balanced XOR trees.
  function automatic step_rows_t advance_rows(input int bits);
    step_rows_t rows;
    crc_t       column;
    rows = '0;
    for (int j = 0; j < CRC_W; j++) begin
      column = crc_t'(1) << j;
      for (int b = 0; b < bits; b++) begin
        column = shift_zero(column);
      end
      for (int i = 0; i < CRC_W; i++) begin
        rows[i][j] = column[i];
      end
    end
    return rows;
  endfunction

  // A set data bit taken from a zero state leaves the polynomial, which the
  // zero bits after it then advance.
  function automatic term_rows_t data_rows();
    term_rows_t rows;
    crc_t       column;
    rows   = '0;
    column = FCS_POLY;
    for (int j = AXIS_DATA_W - 1; j >= 0; j--) begin
      for (int i = 0; i < CRC_W; i++) begin
        rows[i][j] = column[i];
      end
      column = shift_zero(column);
    end
    return rows;
  endfunction

  function automatic crc_t apply_step(input step_rows_t rows, input crc_t crc);
    crc_t result;
    for (int i = 0; i < CRC_W; i++) begin
      result[i] = ^(rows[i] & crc);
    end
    return result;
  endfunction

  function automatic crc_t apply_term(input term_rows_t rows, input logic [AXIS_DATA_W-1:0] data);
    crc_t result;
    for (int i = 0; i < CRC_W; i++) begin
      result[i] = ^(rows[i] & data);
    end
    return result;
  endfunction

  localparam term_rows_t TERM_ROWS = data_rows();
  localparam step_rows_t ADV_8 = advance_rows(8);
  localparam step_rows_t ADV_16 = advance_rows(16);
  localparam step_rows_t ADV_32 = advance_rows(32);
  localparam step_rows_t ADV_64 = advance_rows(64);
  localparam step_rows_t ADV_128 = advance_rows(128);
  localparam step_rows_t ADV_256 = advance_rows(256);

  // ==========================================================================
  // Input register
  // ==========================================================================

  logic                   in_beat_q;
  logic                   in_end_q;
  logic [FCS_BYTES_W-1:0] in_bytes_q;
  logic [AXIS_DATA_W-1:0] in_data_q;
  tag_t                   in_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_beat_q  <= 1'b0;
      in_end_q   <= 1'b0;
      in_bytes_q <= '0;
    end else begin
      in_beat_q  <= beat_valid;
      in_end_q   <= end_valid;
      in_bytes_q <= end_valid ? end_bytes : FCS_BYTES_W'(BEAT_BYTES);
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      in_data_q <= beat_data;
    end
    if (end_valid) begin
      in_tag_q <= end_tag;
    end
  end

  // ==========================================================================
  // Byte alignment
  // ==========================================================================

  // The bytes of a partial beat move to its top. Zeros taken from a zero
  // state add nothing, so the data term stays that of the bytes alone, and
  // an end with no bytes shifts the whole beat out.
  logic [FCS_BYTES_W-1:0] pad_bytes;
  logic                   al_beat_q;
  logic                   al_end_q;
  logic [FCS_BYTES_W-1:0] al_bytes_q;
  logic [AXIS_DATA_W-1:0] al_data_q;
  tag_t                   al_tag_q;

  assign pad_bytes = FCS_BYTES_W'(BEAT_BYTES) - in_bytes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_beat_q  <= 1'b0;
      al_end_q   <= 1'b0;
      al_bytes_q <= '0;
    end else begin
      al_beat_q  <= in_beat_q;
      al_end_q   <= in_end_q;
      al_bytes_q <= in_bytes_q;
    end
  end

  always_ff @(posedge clk) begin
    if (in_beat_q || in_end_q) begin
      al_data_q <= in_data_q << {pad_bytes, 3'b000};
    end
    if (in_end_q) begin
      al_tag_q <= in_tag_q;
    end
  end

  // ==========================================================================
  // Data term
  // ==========================================================================

  logic                   tm_beat_q;
  logic                   tm_end_q;
  logic [FCS_BYTES_W-1:0] tm_bytes_q;
  crc_t                   tm_term_q;
  tag_t                   tm_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tm_beat_q  <= 1'b0;
      tm_end_q   <= 1'b0;
      tm_bytes_q <= '0;
    end else begin
      tm_beat_q  <= al_beat_q;
      tm_end_q   <= al_end_q;
      tm_bytes_q <= al_bytes_q;
    end
  end

  always_ff @(posedge clk) begin
    if (al_beat_q || al_end_q) begin
      tm_term_q <= apply_term(TERM_ROWS, al_data_q);
    end
    if (al_end_q) begin
      tm_tag_q <= al_tag_q;
    end
  end

  // ==========================================================================
  // Frame state
  // ==========================================================================

  // Only full beats close the loop. An end hands the state before its beat
  // and the beat's term to the finishing stages and opens the next frame.
  logic                   open_q;
  crc_t                   state_q;
  crc_t                   seed;
  logic                   full_beat;

  logic                   fin_valid_q;
  logic [FCS_BYTES_W-1:0] fin_bytes_q;
  logic                   fin_short_q;
  crc_t                   fin_state_q;
  crc_t                   fin_term_q;
  tag_t                   fin_tag_q;

  assign seed      = open_q ? state_q : FCS_INIT;
  assign full_beat = tm_beat_q && !tm_end_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= 1'b0;
      state_q     <= FCS_INIT;
      fin_valid_q <= 1'b0;
      fin_bytes_q <= '0;
      fin_short_q <= 1'b0;
    end else begin
      if (tm_end_q) begin
        open_q <= 1'b0;
      end else if (full_beat) begin
        open_q  <= 1'b1;
        state_q <= apply_step(ADV_256, seed) ^ tm_term_q;
      end
      fin_valid_q <= tm_end_q;
      if (tm_end_q) begin
        fin_bytes_q <= tm_bytes_q;
        fin_short_q <= !open_q && (tm_bytes_q < FCS_BYTES_W'(SHORT_BYTES));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tm_end_q) begin
      fin_state_q <= seed;
      fin_term_q  <= tm_term_q;
      fin_tag_q   <= tm_tag_q;
    end
  end

  // ==========================================================================
  // Finishing stages
  // ==========================================================================

  // The state advances by 8n bits as a product of power-of-two steps, two
  // per stage. The term is folded into the residue it must meet, which
  // keeps the last stage to the two steps and the compare.
  logic                   adv1_valid_q;
  logic [FCS_BYTES_W-1:2] adv1_bytes_q;
  logic                   adv1_short_q;
  crc_t                   adv1_state_q;
  crc_t                   adv1_target_q;
  tag_t                   adv1_tag_q;

  logic                   adv2_valid_q;
  logic [FCS_BYTES_W-1:4] adv2_bytes_q;
  logic                   adv2_short_q;
  crc_t                   adv2_state_q;
  crc_t                   adv2_target_q;
  tag_t                   adv2_tag_q;

  crc_t                   adv1_next;
  crc_t                   adv2_next;
  crc_t                   final_state;

  always_comb begin
    adv1_next = fin_state_q;
    if (fin_bytes_q[0]) begin
      adv1_next = apply_step(ADV_8, adv1_next);
    end
    if (fin_bytes_q[1]) begin
      adv1_next = apply_step(ADV_16, adv1_next);
    end

    adv2_next = adv1_state_q;
    if (adv1_bytes_q[2]) begin
      adv2_next = apply_step(ADV_32, adv2_next);
    end
    if (adv1_bytes_q[3]) begin
      adv2_next = apply_step(ADV_64, adv2_next);
    end

    final_state = adv2_state_q;
    if (adv2_bytes_q[4]) begin
      final_state = apply_step(ADV_128, final_state);
    end
    if (adv2_bytes_q[5]) begin
      final_state = apply_step(ADV_256, final_state);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adv1_valid_q <= 1'b0;
      adv1_bytes_q <= '0;
      adv1_short_q <= 1'b0;
      adv2_valid_q <= 1'b0;
      adv2_bytes_q <= '0;
      adv2_short_q <= 1'b0;
      done_valid   <= 1'b0;
      done_fail    <= 1'b0;
    end else begin
      adv1_valid_q <= fin_valid_q;
      adv2_valid_q <= adv1_valid_q;
      done_valid   <= adv2_valid_q;
      if (fin_valid_q) begin
        adv1_bytes_q <= fin_bytes_q[FCS_BYTES_W-1:2];
        adv1_short_q <= fin_short_q;
      end
      if (adv1_valid_q) begin
        adv2_bytes_q <= adv1_bytes_q[FCS_BYTES_W-1:4];
        adv2_short_q <= adv1_short_q;
      end
      if (adv2_valid_q) begin
        done_fail <= adv2_short_q || (final_state != adv2_target_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fin_valid_q) begin
      adv1_state_q  <= adv1_next;
      adv1_target_q <= FCS_RESIDUE ^ fin_term_q;
      adv1_tag_q    <= fin_tag_q;
    end
    if (adv1_valid_q) begin
      adv2_state_q  <= adv2_next;
      adv2_target_q <= adv1_target_q;
      adv2_tag_q    <= adv1_tag_q;
    end
    if (adv2_valid_q) begin
      done_tag <= adv2_tag_q;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // ends in flight, one bit per cycle of latency
  logic [FCS_LATENCY-1:0] owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= {owed_q[FCS_LATENCY-2:0], end_valid};
    end
  end

  a_end_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
    end_valid |-> int'(end_bytes) <= BEAT_BYTES && (beat_valid == (end_bytes != '0)));
  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({beat_valid, end_valid}));
  a_done_latency :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid == owed_q[FCS_LATENCY-1]);
  a_done_known :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> !$isunknown(done_fail));
  a_stage_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
    fin_valid_q |-> int'(fin_bytes_q) <= BEAT_BYTES);
  a_open_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) tm_end_q |=> !open_q);
`endif

endmodule
