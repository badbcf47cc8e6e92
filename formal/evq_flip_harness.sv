// Event queue pointer flip harness

module qtm_rdv_evq_flip_harness (
    input logic            clk_i,
    input logic            rst_ni,
    input logic      [1:0] push_i,
    input logic [1:0][1:0] data_i,
    input logic            pop_i,
    input logic      [3:0] flip_sel_i
);

  localparam int unsigned Depth = 4;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned StateBits = 2 * $clog2(Depth) + CountWidth + 1;

  logic [1:0] dropped;
  logic valid;
  logic [CountWidth-1:0] count;
  logic [1:0] data;
  logic parity_err;

  // The sby script inverts one bit of the control state at its register input while
  // flip_sel_i selects it
  qtm_rdv_evq #(
      .Width (2),
      .Depth (Depth),
      .Writes(2)
  ) u_evq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (push_i),
      .data_i      (data_i),
      .dropped_o   (dropped),
      .valid_o     (valid),
      .count_o     (count),
      .pop_i       (pop_i),
      .data_o      (data),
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

  // Start in reset; flip once outside reset
  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (flip) assume (rst_ni && !flip_done_q && (flip_sel_i <= 4'(StateBits)));
  end

  // Flag the flip in the cycle it is visible, and nothing without one
  always_comb begin
    if (started_q && flipped_q) assert (parity_err);
    if (started_q && !flip_done_q) assert (!parity_err);
  end

endmodule
