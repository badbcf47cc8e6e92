// CRC-32 over 128-bit beats

module qtm_crc32 (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         valid_i,
    input  logic         first_i,
    input  logic         last_i,
    input  logic [127:0] data_i,
    input  logic [ 15:0] keep_i,
    output logic         valid_o,
    output logic [ 31:0] crc_o
);

  localparam int unsigned CrcWidth = 32;
  localparam int unsigned BeatBytes = 16;
  localparam int unsigned BeatWidth = 8 * BeatBytes;
  localparam int unsigned PadWidth = 4;
  localparam logic [CrcWidth-1:0] Poly = 32'hEDB8_8320;
  localparam logic [CrcWidth-1:0] InitValue = '1;

  typedef logic [CrcWidth-1:0][CrcWidth-1:0] state_rows_t;
  typedef logic [CrcWidth-1:0][BeatWidth-1:0] data_rows_t;
  typedef logic [BeatBytes-1:0][CrcWidth-1:0][CrcWidth-1:0] unshift_rows_t;

  // Step the reflected register by one message bit
  function automatic logic [CrcWidth-1:0] step(input logic [CrcWidth-1:0] state,
                                               input logic bit_in);
    return (state >> 1) ^ ((state[0] ^ bit_in) ? Poly : '0);
  endfunction

  // Undo one step with a zero message bit, which works because the top bit of Poly is set
  function automatic logic [CrcWidth-1:0] unstep(input logic [CrcWidth-1:0] state);
    logic [CrcWidth-2:0] folded;
    folded = state[CrcWidth-2:0] ^ (state[CrcWidth-1] ? Poly[CrcWidth-2:0] : '0);
    return {folded, state[CrcWidth-1]};
  endfunction

  function automatic logic [CrcWidth-1:0] advance(input logic [CrcWidth-1:0] state,
                                                  input logic [BeatWidth-1:0] beat);
    logic [CrcWidth-1:0] result = state;
    for (int i = 0; i < BeatWidth; i++) begin
      result = step(result, beat[i]);
    end
    return result;
  endfunction

  function automatic state_rows_t state_rows();
    state_rows_t rows;
    for (int k = 0; k < CrcWidth; k++) begin
      logic [CrcWidth-1:0] column = advance(CrcWidth'(1) << k, '0);
      for (int b = 0; b < CrcWidth; b++) begin
        rows[b][k] = column[b];
      end
    end
    return rows;
  endfunction

  function automatic data_rows_t data_rows();
    data_rows_t rows;
    for (int j = 0; j < BeatWidth; j++) begin
      logic [CrcWidth-1:0] column = advance('0, BeatWidth'(1) << j);
      for (int b = 0; b < CrcWidth; b++) begin
        rows[b][j] = column[b];
      end
    end
    return rows;
  endfunction

  function automatic unshift_rows_t unshift_rows();
    unshift_rows_t rows;
    for (int p = 0; p < BeatBytes; p++) begin
      for (int k = 0; k < CrcWidth; k++) begin
        logic [CrcWidth-1:0] column = CrcWidth'(1) << k;
        for (int i = 0; i < 8 * p; i++) begin
          column = unstep(column);
        end
        for (int b = 0; b < CrcWidth; b++) begin
          rows[p][b][k] = column[b];
        end
      end
    end
    return rows;
  endfunction

  localparam state_rows_t StateRows = state_rows();
  localparam data_rows_t DataRows = data_rows();
  localparam unshift_rows_t UnshiftRows = unshift_rows();

  logic [BeatWidth-1:0] masked_data;
  logic [CrcWidth-1:0] state_in;
  logic [CrcWidth-1:0] state_next;
  logic [CrcWidth-1:0] state_q;
  logic [PadWidth-1:0] pad;
  logic [PadWidth-1:0] pad_q;
  logic done_q;
  logic [CrcWidth-1:0] unshifted;

  // Zero the bytes that are not kept
  for (genvar i = 0; i < BeatBytes; i++) begin : g_mask
    assign masked_data[8*i+:8] = keep_i[i] ? data_i[8*i+:8] : 8'h00;
  end

  // Count the pad bytes of a partial beat
  always_comb begin
    pad = '0;
    for (int i = 0; i < BeatBytes; i++) begin
      pad += PadWidth'(!keep_i[i]);
    end
  end

  // Stage one: a whole beat with zero padding
  assign state_in = first_i ? InitValue : state_q;

  for (genvar b = 0; b < CrcWidth; b++) begin : g_next
    assign state_next[b] = (^(state_in & StateRows[b])) ^ (^(masked_data & DataRows[b]));
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= InitValue;
      pad_q   <= '0;
      done_q  <= 1'b0;
    end else begin
      if (valid_i && (keep_i != '0)) begin
        state_q <= state_next;
        pad_q   <= pad;
      end else if (valid_i && first_i) begin
        state_q <= InitValue;
        pad_q   <= '0;
      end
      done_q <= valid_i && last_i;
    end
  end

  // Stage two: take the pad bytes back out and invert
  for (genvar b = 0; b < CrcWidth; b++) begin : g_unshift
    assign unshifted[b] = ^(state_q & UnshiftRows[pad_q][b]);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= done_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_q) begin
      crc_o <= ~unshifted;
    end
  end

endmodule
