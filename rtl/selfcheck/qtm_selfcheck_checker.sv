// Self-check assertions

module qtm_selfcheck_checker #(
    parameter int unsigned NumFatal = 1,
    parameter int unsigned NumRails = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumFatal-1:0] fatal_i,
    input logic [NumRails-1:0][1:0] rails_i,
    input logic halt_req_i,
    input logic freeze_o,
    input logic halt_o
);

  logic rail_bad;

  always_comb begin
    rail_bad = 1'b0;
    for (int unsigned r = 0; r < NumRails; r++) begin
      rail_bad = rail_bad || (rails_i[r][0] == rails_i[r][1]);
    end
  end

  // A check that spans an edge also takes the sampled reset of that edge, because the disable
  // condition reads the current reset, which a one-cycle reset has already released there

  // Freeze within two cycles of any error
  a_freeze_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rst_ni && ((fatal_i != '0) || rail_bad || halt_req_i) |-> ##[1:2] freeze_o);

  a_freeze_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && freeze_o |=> freeze_o);

  a_halt_with_freeze :
  assert property (@(posedge clk_i) disable iff (!rst_ni) halt_o == freeze_o);

  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |=> !freeze_o || !rst_ni);

endmodule
