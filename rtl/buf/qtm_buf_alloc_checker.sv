// Slot allocator assertions

module qtm_buf_alloc_checker
  import qtm_pkg::*;
#(
    parameter int unsigned NumAlloc = 3,
    parameter int unsigned NumFree = 6,
    parameter logic [NumAlloc-1:0] OnDemand = '0
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                halt_i,
    input logic [ NumAlloc-1:0]                alloc_valid_o,
    input logic [ NumAlloc-1:0]                alloc_ready_i,
    input logic [ NumAlloc-1:0][SlotWidth-1:0] alloc_slot_o,
    input logic [  NumFree-1:0]                free_valid_i,
    input logic [  NumFree-1:0][SlotWidth-1:0] free_slot_i,
    input logic                                lend_i,
    input logic [SlotWidth-1:0]                lend_slot_i
);

  logic [NumSlots-1:0] allocated_q;
  logic [NumAlloc-1:0] take;

  assign take = alloc_valid_o & alloc_ready_i;

  // Shadow the slots held by clients
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      allocated_q <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        logic released;
        logic taken;
        released = 1'b0;
        taken = 1'b0;
        for (int i = 0; i < NumFree; i++) begin
          released |= free_valid_i[i] && (free_slot_i[i] == SlotWidth'(s)) &&
              !(lend_i && (lend_slot_i == SlotWidth'(s)));
        end
        for (int p = 0; p < NumAlloc; p++) begin
          taken |= take[p] && (alloc_slot_o[p] == SlotWidth'(s));
        end
        if (taken) begin
          allocated_q[s] <= 1'b1;
        end else if (released) begin
          allocated_q[s] <= 1'b0;
        end
      end
    end
  end

  // A check that spans an edge also takes the sampled reset of that edge, because the disable
  // condition reads the current reset, which a one-cycle reset has already released there

  for (genvar p = 0; p < NumAlloc; p++) begin : g_port
    // Never offer a slot that a client holds
    a_offer_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     alloc_valid_o[p] |-> !allocated_q[alloc_slot_o[p]])
    else $error("%m: slot %0d offered while allocated", alloc_slot_o[p]);

    a_take_recorded :
    assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && take[p] |=> allocated_q[$past(
        alloc_slot_o[p]
    )])
    else $error("%m: taken slot not recorded");

    // An offer stays until it is taken, or while its port asks if it is one that asks
    a_offer_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni || halt_i)
                     rst_ni && alloc_valid_o[p] && !alloc_ready_i[p] && !OnDemand[p] ##1 !halt_i |->
                     alloc_valid_o[p] && $stable(
        alloc_slot_o[p]
    ))
    else $error("%m: offer withdrawn");

    // Two ports never hold the same offer
    for (genvar q = p + 1; q < NumAlloc; q++) begin : g_other
      a_offers_differ :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       alloc_valid_o[p] && alloc_valid_o[q] |-> alloc_slot_o[p] != alloc_slot_o[q])
      else $error("%m: one slot offered on two ports");
    end
  end

endmodule
