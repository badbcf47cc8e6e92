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
    output logic [ 31:0] crc_o,
    output logic         gap_o
);

  // Cycles from the last beat to the result, read by the bound checker and stated for users
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned Latency = 3;
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned CrcWidth = 32;
  localparam int unsigned BeatBytes = 16;
  localparam int unsigned BeatWidth = 8 * BeatBytes;
  localparam int unsigned PadWidth = 4;
  localparam int unsigned FoldWidth = 2;
  localparam int unsigned FoldWays = 1 << FoldWidth;
  localparam int unsigned FoldBits = 8;
  localparam int unsigned UnshiftBits = FoldBits * FoldWays;
  localparam logic [CrcWidth-1:0] Poly = 32'hEDB8_8320;
  localparam logic [CrcWidth-1:0] InitValue = '1;

  typedef logic [CrcWidth-1:0][CrcWidth-1:0] state_rows_t;
  typedef logic [CrcWidth-1:0][BeatWidth-1:0] data_rows_t;
  typedef logic [FoldWays-1:0][CrcWidth-1:0][CrcWidth-1:0] fold_rows_t;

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

  function automatic logic [CrcWidth-1:0] unshift(input logic [CrcWidth-1:0] state,
                                                  input int unsigned bits);
    logic [CrcWidth-1:0] result = state;
    for (int unsigned i = 0; i < bits; i++) begin
      result = unstep(result);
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

  // Rows of a whole-beat advance followed by an unshift of 0 to 3 steps of the given size
  function automatic fold_rows_t fold_rows(input bit after_beat, input int unsigned bits);
    fold_rows_t rows;
    for (int p = 0; p < FoldWays; p++) begin
      for (int k = 0; k < CrcWidth; k++) begin
        logic [CrcWidth-1:0] column = CrcWidth'(1) << k;
        if (after_beat) begin
          column = advance(column, '0);
        end
        column = unshift(column, bits * p);
        for (int b = 0; b < CrcWidth; b++) begin
          rows[p][b][k] = column[b];
        end
      end
    end
    return rows;
  endfunction

  function automatic logic [FoldWays-1:0][CrcWidth-1:0] fold_init();
    logic [FoldWays-1:0][CrcWidth-1:0] values;
    for (int p = 0; p < FoldWays; p++) begin
      values[p] = unshift(advance(InitValue, '0), FoldBits * p);
    end
    return values;
  endfunction

  localparam state_rows_t StateRows = state_rows();
  localparam data_rows_t DataRows = data_rows();
  localparam fold_rows_t FoldStateRows = fold_rows(1'b1, FoldBits);
  localparam fold_rows_t FoldBeatRows = fold_rows(1'b0, FoldBits);
  localparam fold_rows_t UnshiftRows = fold_rows(1'b0, UnshiftBits);
  localparam logic [CrcWidth-1:0] StateInit = advance(InitValue, '0);
  localparam logic [FoldWays-1:0][CrcWidth-1:0] FoldInit = fold_init();

  logic [BeatWidth-1:0] masked_data;
  logic [PadWidth-1:0] pad;
  logic [CrcWidth-1:0] beat_term;
  logic [CrcWidth-1:0] beat_term_q;
  logic [FoldWidth-1:0] high_pad_q;
  logic [FoldWays-1:0] low_pick;
  logic [FoldWays-1:0] state_pick_q;
  logic [FoldWays-1:0] start_pick_q;
  logic [FoldWays-1:0] beat_pick_q;
  logic advance_q;
  logic init_q;
  logic last_q;
  logic [CrcWidth-1:0] state_term;
  logic [CrcWidth-1:0] state_next;
  logic [CrcWidth-1:0] state_q;
  logic [FoldWays-1:0][CrcWidth-1:0] fold_state;
  logic [FoldWays-1:0][CrcWidth-1:0] fold_beat;
  logic [CrcWidth-1:0] fold_pick;
  logic [CrcWidth-1:0] fold_q;
  logic [FoldWays-1:0] high_pick;
  logic [FoldWays-1:0] high_pick_q;
  logic done_q;
  logic [FoldWays-1:0][CrcWidth-1:0] unshifted;
  logic [CrcWidth-1:0] unshift_pick;
  logic run_keep;
  logic gap_beat;
  logic gap_next;
  logic partial_q;
  logic gap_q;
  logic gap_done_q;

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

  // Flag a packet whose marked bytes have a gap. The state loop advances whole beats, so it
  // gives the CRC over the marked bytes only while no marked byte follows an unmarked one, apart
  // from whole null beats, which it skips.
  always_comb begin
    run_keep = 1'b1;
    for (int i = 1; i < BeatBytes; i++) begin
      run_keep &= keep_i[i-1] || !keep_i[i];
    end
  end

  assign gap_beat = !run_keep || (!first_i && partial_q && (keep_i != '0));
  assign gap_next = (!first_i && gap_q) || gap_beat;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      partial_q <= 1'b0;
      gap_q     <= 1'b0;
    end else if (valid_i) begin
      partial_q <= (!first_i && partial_q) || ((keep_i != '0) && (keep_i != '1));
      gap_q     <= gap_next;
    end
  end

  // Stage one: the beat's own term, apart from the state loop
  for (genvar b = 0; b < CrcWidth; b++) begin : g_beat
    assign beat_term[b] = ^(masked_data & DataRows[b]);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      advance_q <= 1'b0;
      init_q    <= 1'b0;
      last_q    <= 1'b0;
    end else begin
      advance_q <= valid_i && (keep_i != '0);
      init_q    <= valid_i && first_i;
      last_q    <= valid_i && last_i;
    end
  end

  // Decode the low pad bytes into one-hot picks, split by the first beat
  for (genvar p = 0; p < FoldWays; p++) begin : g_low_pick
    assign low_pick[p] = pad[FoldWidth-1:0] == FoldWidth'(p);
  end

  always_ff @(posedge clk_i) begin
    beat_term_q  <= beat_term;
    high_pad_q   <= pad[PadWidth-1:FoldWidth];
    state_pick_q <= low_pick & {FoldWays{!first_i}};
    start_pick_q <= low_pick & {FoldWays{first_i}};
    beat_pick_q  <= low_pick;
  end

  // Stage two: advance the state and fold out the low pad bytes
  for (genvar b = 0; b < CrcWidth; b++) begin : g_next
    assign state_term[b] = ^(state_q & StateRows[b]);
  end

  for (genvar p = 0; p < FoldWays; p++) begin : g_fold
    for (genvar b = 0; b < CrcWidth; b++) begin : g_bit
      assign fold_state[p][b] = ^(state_q & FoldStateRows[p][b]);
      assign fold_beat[p][b]  = ^(beat_term_q & FoldBeatRows[p][b]);
    end
  end

  // Select the start value after the trees, to keep the first flag off the deep paths
  assign state_next = (init_q ? StateInit : state_term) ^ beat_term_q;

  // Pick one fold with and-or terms, so no select drives a mux tree
  always_comb begin
    logic [CrcWidth-1:0] state_part;
    logic [CrcWidth-1:0] beat_part;
    state_part = '0;
    beat_part  = '0;
    for (int p = 0; p < FoldWays; p++) begin
      state_part |= ({CrcWidth{state_pick_q[p]}} & fold_state[p]) |
          ({CrcWidth{start_pick_q[p]}} & FoldInit[p]);
      beat_part |= {CrcWidth{beat_pick_q[p]}} & fold_beat[p];
    end
    fold_pick = state_part ^ beat_part;
  end

  // An empty last beat keeps the fold of the beat before it
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= InitValue;
      done_q  <= 1'b0;
    end else begin
      if (advance_q) begin
        state_q <= state_next;
      end else if (init_q) begin
        state_q <= InitValue;
      end
      done_q <= last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (last_q) begin
      gap_done_q <= gap_q;
    end
  end

  for (genvar p = 0; p < FoldWays; p++) begin : g_high_pick
    assign high_pick[p] = high_pad_q == FoldWidth'(p);
  end

  always_ff @(posedge clk_i) begin
    if (advance_q) begin
      fold_q <= fold_pick;
      high_pick_q <= high_pick;
    end else if (init_q) begin
      fold_q <= InitValue;
      high_pick_q <= FoldWays'(1);
    end
  end

  // Stage three: take the high pad bytes back out and invert
  for (genvar p = 0; p < FoldWays; p++) begin : g_unshift
    for (genvar b = 0; b < CrcWidth; b++) begin : g_bit
      assign unshifted[p][b] = ^(fold_q & UnshiftRows[p][b]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
    end else begin
      valid_o <= done_q;
    end
  end

  always_comb begin
    unshift_pick = '0;
    for (int p = 0; p < FoldWays; p++) begin
      unshift_pick |= {CrcWidth{high_pick_q[p]}} & unshifted[p];
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_q) begin
      crc_o <= ~unshift_pick;
      gap_o <= gap_done_q;
    end
  end

endmodule
