// FIFO pointer flip harness

module qtm_fifo_flip_harness #(
    parameter int unsigned Depth = 4
) (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       clear_i,
    input logic       in_valid_i,
    input logic [1:0] in_data_i,
    input logic       out_ready_i,
    input logic [3:0] flip_sel_i
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned StateBits = 2 * PtrWidth + CountWidth + 4;

  logic in_ready;
  logic out_valid;
  logic [1:0] out_data;
  logic [CountWidth-1:0] count;
  logic parity_err;

  // The sby script inverts one bit of the control state at its register input while
  // flip_sel_i selects it, which is a single upset at that clock edge
  qtm_fifo #(
      .Width(2),
      .Depth(Depth)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (clear_i),
      .in_valid_i  (in_valid_i),
      .in_ready_o  (in_ready),
      .in_data_i   (in_data_i),
      .out_valid_o (out_valid),
      .out_ready_i (out_ready_i),
      .out_data_o  (out_data),
      .count_o     (count),
      .parity_err_o(parity_err)
  );

  logic started_q = 1'b0;
  logic flip_done_q = 1'b0;
  logic flipped_q = 1'b0;
  logic flip;

  assign flip = flip_sel_i != '0;

  always_ff @(posedge clk_i) begin
    started_q   <= 1'b1;
    flipped_q   <= flip;
    flip_done_q <= flip_done_q || flip;
  end

  // Start in reset; flip once, outside reset and clear, and stay out of reset one more cycle
  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (flip) assume (rst_ni && !clear_i && !flip_done_q && (flip_sel_i <= 4'(StateBits)));
    if (flipped_q) assume (rst_ni);
  end

  // Flag the flip in the cycle it is visible, and nothing without one
  always_comb begin
    if (started_q && flipped_q) assert (parity_err);
    if (started_q && !flip_done_q) assert (!parity_err);
  end

endmodule
