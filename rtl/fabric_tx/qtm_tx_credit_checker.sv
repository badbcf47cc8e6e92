// Read reservation assertions

module qtm_tx_credit_checker
  import qtm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic avail,
    input logic take,
    input logic [TxEntryWidth:0] free_count,
    input logic [TxEntryWidth:0] reserved_q,
    input logic rsp_alloc,
    input logic rsp_release
);

  // Acceptance takes a credit only while one is offered
  a_take_avail :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> avail);

  // Reservations never exceed the free entries, so a reserved response always finds one
  a_not_overcommitted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserved_q <= free_count);

  a_alloc_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rsp_alloc || rsp_release) |-> (reserved_q != '0));

  a_one_return :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rsp_alloc && rsp_release));

endmodule
