// Round-robin arbiter

module qtm_rr_arb #(
    parameter int unsigned Num = 4
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic [Num-1:0] req_i,
    input  logic           advance_i,
    output logic [Num-1:0] gnt_o
);

  // Requester 0 never lies above a grant, so its mask bit is not stored
  logic [Num-1:1] mask_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Num-1:0] next_mask;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [Num-1:0] masked_req;
  logic [Num-1:0] masked_gnt;
  logic [Num-1:0] plain_gnt;

  // Pick the lowest requester above the last grant, else the lowest one
  assign masked_req = req_i & {mask_q, 1'b0};
  assign masked_gnt = masked_req & (~masked_req + 1'b1);
  assign plain_gnt = req_i & (~req_i + 1'b1);
  assign gnt_o = (masked_req != '0) ? masked_gnt : plain_gnt;

  // Rotate priority past the granted requester
  assign next_mask = ~((gnt_o << 1) - 1'b1);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mask_q <= '0;
    end else if (advance_i && (gnt_o != '0)) begin
      mask_q <= next_mask[Num-1:1];
    end
  end

endmodule
