// Freed slot set assertions

module qtm_tx_free_slots_checker
  import qtm_pkg::*;
#(
    parameter int unsigned Writes = 8
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Writes-1:0] req_valid_q,
    input logic [Writes-1:0][SlotWidth-1:0] req_slot_q,
    input logic [NumSlots-1:0] free_q,
    input logic out_valid_q,
    input logic [SlotWidth-1:0] out_slot_q
);

  // A slot is freed once: never while it is already in the set or offered, and never by two
  // writes of one cycle
  logic [Writes-1:0] twice;

  always_comb begin
    twice = '0;
    for (int unsigned k = 0; k < Writes; k++) begin
      for (int unsigned j = 0; j < k; j++) begin
        if (req_valid_q[j] && req_valid_q[k] && (req_slot_q[j] == req_slot_q[k])) begin
          twice[k] = 1'b1;
        end
      end
    end
  end

  for (genvar k = 0; k < Writes; k++) begin : g_once
    a_free_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_valid_q[k] |-> !free_q[req_slot_q[k]] && !twice[k] &&
        !(out_valid_q && (out_slot_q == req_slot_q[k])));
  end

  // The offered slot has left the set
  a_offer_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_q |-> !free_q[out_slot_q]);

endmodule
