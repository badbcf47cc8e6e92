// Event queue pointer upset checks

module qtm_rdv_evq_proof_checker #(
    parameter int unsigned Depth = 8,
    localparam int unsigned PtrWidth = $clog2(Depth),
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [  PtrWidth-1:0] write_ptr_q,
    input logic [  PtrWidth-1:0] write_ptr_d,
    input logic [  PtrWidth-1:0] read_ptr_q,
    input logic [  PtrWidth-1:0] read_ptr_d,
    input logic [CountWidth-1:0] count_q,
    input logic [CountWidth-1:0] count_d,
    input logic                  state_parity_q,
    input logic                  head_bad,
    input logic                  parity_err_o
);

  localparam int unsigned StateWidth = 2 * PtrWidth + CountWidth + 1;

  logic [StateWidth-1:0] expected_q;
  logic [StateWidth-1:0] difference;
  logic check_q;

  // Keep what the next-state logic gave each register
  always_ff @(posedge clk_i) begin
    expected_q <= {write_ptr_d, read_ptr_d, count_d, ^{read_ptr_d, write_ptr_d, count_d}};
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      check_q <= 1'b0;
    end else begin
      check_q <= 1'b1;
    end
  end

  // A single bit that differs is an upset of one bit of the control state
  assign difference = {write_ptr_q, read_ptr_q, count_q, state_parity_q} ^ expected_q;

  a_upset_flagged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_q && $onehot(
      difference
  ) |-> parity_err_o)
  else $error("%m: control state upset not flagged");

  a_no_false_alarm :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   check_q && (difference == '0) && !head_bad |-> !parity_err_o)
  else $error("%m: state error without an upset");

endmodule

bind qtm_rdv_evq qtm_rdv_evq_proof_checker #(
    .Depth(Depth)
) u_evq_proof_checker (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .write_ptr_q   (write_ptr_q),
    .write_ptr_d   (write_ptr_d),
    .read_ptr_q    (read_ptr_q),
    .read_ptr_d    (read_ptr_d),
    .count_q       (count_q),
    .count_d       (count_d),
    .state_parity_q(state_parity_q),
    .head_bad      (valid_o && (^mem_q[read_ptr_q])),
    .parity_err_o  (parity_err_o)
);
