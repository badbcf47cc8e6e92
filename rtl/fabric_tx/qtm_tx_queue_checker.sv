// New packet register assertions

module qtm_tx_queue_checker
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic load_i,
    input logic np_room_o,
    input logic np_take_i,
    input logic np_valid_o,
    input logic [NewPackets-1:0] np_valid_q,
    input logic [NewPackets-1:0] np_ready,
    input logic [NodeWidth-1:0] np_dst_0,
    input logic [NodeWidth-1:0] np_dst_1,
    input logic np_select,
    input logic np_tail,
    input logic [NewPackets-1:0] peer_hold,
    input logic hand_np,
    input logic hand_index,
    input logic [NewPackets-1:0] rsp_behind
);

  // Load only into a free register
  a_np_load_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> np_room_o);

  // Take only an offered packet that may leave
  a_np_take_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      np_take_i |-> np_valid_o && np_ready[np_select]);

  // A packet held for older packets of its node on the peer port never leaves
  a_np_take_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) np_take_i |-> !peer_hold[np_select]);

  // The younger packet passes the older one only to another destination
  a_np_pass_other :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (np_take_i && (np_valid_q == '1) && (np_select == np_tail)) |-> (np_dst_0 != np_dst_1));

  // A new packet is never handed to the peer port ahead of an older response to its node
  a_np_hand_behind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hand_np |-> !rsp_behind[hand_index]);

endmodule
