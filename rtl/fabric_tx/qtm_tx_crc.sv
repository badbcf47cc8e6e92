// Transmit CRC pipeline

module qtm_tx_crc
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic advance_i,
    input logic in_valid_i,
    input beat_t in_beat_i,
    output logic out_valid_o,
    output beat_t out_beat_o,
    output logic [CrcWidth-1:0] out_crc_o,
    output logic [CrcWidth-1:0] held_crc_o
);

  localparam logic [CrcWidth-1:0] Poly = 32'hEDB8_8320;
  localparam logic [CrcWidth-1:0] InitValue = '1;

  // CRC register after 16 bytes from a zero start
  function automatic logic [CrcWidth-1:0] crc_serial(input logic [FabDataWidth-1:0] beat);
    logic [CrcWidth-1:0] state;
    state = '0;
    for (int unsigned i = 0; i < FabDataWidth; i++) begin
      state = (state >> 1) ^ ((state[0] ^ beat[i]) ? Poly : '0);
    end
    return state;
  endfunction

  // List the beat bits that feed each CRC bit
  typedef logic [CrcWidth-1:0][FabDataWidth-1:0] crc_matrix_t;

  function automatic crc_matrix_t beat_matrix();
    crc_matrix_t matrix;
    logic [CrcWidth-1:0] column;
    matrix = '0;
    for (int unsigned i = 0; i < FabDataWidth; i++) begin
      column = crc_serial(FabDataWidth'(1) << i);
      for (int unsigned j = 0; j < CrcWidth; j++) begin
        matrix[j][i] = column[j];
      end
    end
    return matrix;
  endfunction

  localparam crc_matrix_t BeatMatrix = beat_matrix();

  // Spell the matrix out as one XOR reduction per bit. The serial form came out of synthesis as
  // chains some 35 gates deep, which missed the clock.
  function automatic logic [CrcWidth-1:0] crc_beat(input logic [FabDataWidth-1:0] beat);
    logic [CrcWidth-1:0] crc;
    for (int unsigned j = 0; j < CrcWidth; j++) begin
      crc[j] = ^(beat & BeatMatrix[j]);
    end
    return crc;
  endfunction

  // Advance a running state over 16 bytes of zeros
  function automatic logic [CrcWidth-1:0] crc_advance(input logic [CrcWidth-1:0] state);
    logic [CrcWidth-1:0] crc;
    for (int unsigned j = 0; j < CrcWidth; j++) begin
      crc[j] = ^(state & BeatMatrix[j][CrcWidth-1:0]);
    end
    return crc;
  endfunction

  localparam logic [CrcWidth-1:0] InitAdvance = crc_serial(FabDataWidth'(InitValue));

  // Stage 1: beat from the builder
  logic r1_valid_q;
  beat_t r1_beat_q;
  logic [CrcWidth-1:0] state_q;
  logic [CrcWidth-1:0] start_state;
  logic [FabDataWidth-1:0] folded;
  logic [FabDataWidth-1:0] lane_mask;
  logic [FabDataWidth-1:0] masked;
  logic [FabDataWidth-1:0] aligned;
  logic [CrcWidth-1:0] residue;
  logic [ByteCountWidth-1:0] count;
  logic [CrcWidth-1:0] state_term;
  logic [CrcWidth-1:0] next_state;

  assign start_state = r1_beat_q.first ? InitValue : state_q;
  assign folded = r1_beat_q.data ^ {{(FabDataWidth - CrcWidth) {1'b0}}, start_state};
  assign count = r1_beat_q.data_bytes;

  // Add the data and state terms of a full beat apart, so that the state loop holds only the
  // 32-input advance and one XOR behind the data matrix
  assign state_term = r1_beat_q.first ? InitAdvance : crc_advance(state_q);
  assign next_state = crc_beat(r1_beat_q.data) ^ state_term;

  // Fold the running state into the first four bytes, keep the packet bytes, and move them to the
  // top lanes. Leading zero bytes leave a zero CRC register unchanged, so one 16-byte matrix serves
  // every length.
  always_comb begin
    lane_mask = '0;
    for (int unsigned i = 0; i < BeatBytes; i++) begin
      if (ByteCountWidth'(i) < count) begin
        lane_mask[8*i+:8] = 8'hFF;
      end
    end
    masked  = folded & lane_mask;
    aligned = masked << (8 * (BeatBytes - 32'(count)));
    residue = (count < ByteCountWidth'(3'd4)) ? (start_state >> (8 * 32'(count))) : '0;
  end

  // Stage 2: aligned bytes of the last data beat
  logic r2_valid_q;
  beat_t r2_beat_q;
  logic [FabDataWidth-1:0] r2_aligned_q;
  logic [CrcWidth-1:0] r2_residue_q;

  // Stage 3: finished CRC
  logic r3_valid_q;
  beat_t r3_beat_q;
  logic [CrcWidth-1:0] r3_crc_q;
  logic [CrcWidth-1:0] held_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      r1_valid_q <= 1'b0;
      r1_beat_q <= '0;
      r2_valid_q <= 1'b0;
      r2_beat_q <= '0;
      r2_aligned_q <= '0;
      r2_residue_q <= '0;
      r3_valid_q <= 1'b0;
      r3_beat_q <= '0;
      r3_crc_q <= '0;
      state_q <= '0;
      held_q <= '0;
    end else if (advance_i) begin
      r1_valid_q <= in_valid_i;
      r1_beat_q <= in_beat_i;
      r2_valid_q <= r1_valid_q;
      r2_beat_q <= r1_beat_q;
      r2_aligned_q <= aligned;
      r2_residue_q <= residue;
      r3_valid_q <= r2_valid_q;
      r3_beat_q <= r2_beat_q;
      r3_crc_q <= ~(crc_beat(r2_aligned_q) ^ r2_residue_q);

      // Advance the running state over a full beat
      if (r1_valid_q && !r1_beat_q.crc_end && (r1_beat_q.data_bytes != '0)) begin
        state_q <= next_state;
      end

      // Keep the CRC for a tail beat
      if (r3_valid_q && r3_beat_q.crc_end) begin
        held_q <= r3_crc_q;
      end
    end
  end

  assign out_valid_o = r3_valid_q;
  assign out_beat_o  = r3_beat_q;
  assign out_crc_o   = r3_crc_q;
  assign held_crc_o  = held_q;

endmodule
