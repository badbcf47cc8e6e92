// Slot allocator assertions

module qtm_buf_alloc_checker
  import qtm_pkg::*;
#(
    parameter int unsigned NumFree = 5
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                alloc_valid_o,
    input logic                                alloc_ready_i,
    input logic [SlotWidth-1:0]                alloc_slot_o,
    input logic [  NumFree-1:0]                free_valid_i,
    input logic [  NumFree-1:0][SlotWidth-1:0] free_slot_i
);

  logic [NumSlots-1:0] allocated_q;
  logic take;

  assign take = alloc_valid_o && alloc_ready_i;

  // Shadow the slots held by clients
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      allocated_q <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        logic released;
        released = 1'b0;
        for (int i = 0; i < NumFree; i++) begin
          released |= free_valid_i[i] && (free_slot_i[i] == SlotWidth'(s));
        end
        if (take && alloc_slot_o == SlotWidth'(s)) begin
          allocated_q[s] <= 1'b1;
        end else if (released) begin
          allocated_q[s] <= 1'b0;
        end
      end
    end
  end

  // Never offer a slot that a client holds
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_o |-> !allocated_q[alloc_slot_o])
  else $error("%m: slot %0d offered while allocated", alloc_slot_o);

  assert property (@(posedge clk_i) disable iff (!rst_ni) take |=> allocated_q[$past(alloc_slot_o)])
  else $error("%m: taken slot not recorded");

endmodule
