// Relay fetch hold assertions

module qtm_tx_fetch_checker
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [TxEntries-1:0] relay_fetch,
    input logic [NodeWidth-1:0] ent_dst[TxEntries],
    input logic own_down,
    input logic relay_busy,
    input logic rd_go,
    input logic rd_from_rt,
    input logic [NodeWidth-1:0] rd_dst,
    input logic rt_valid,
    input logic rt_first,
    input logic [NewPackets-1:0] np_valid,
    input logic [NodeWidth-1:0] np_dst[NewPackets],
    input logic np_head,
    input logic room,
    input logic ho_valid,
    input logic action_handoff,
    input logic rt_doomed,
    input logic [NewPackets-1:0] np_doomed
);

  // Find the nodes whose relayed response is being fetched again
  logic np_tail;
  logic fetch_rd;
  logic fetch_head;
  logic fetch_tail;
  logic tail_free;

  assign np_tail = !np_head;

  always_comb begin
    fetch_rd   = 1'b0;
    fetch_head = 1'b0;
    fetch_tail = 1'b0;
    for (int unsigned i = 0; i < TxEntries; i++) begin
      if (relay_fetch[i]) begin
        fetch_rd   = fetch_rd || (ent_dst[i] == rd_dst);
        fetch_head = fetch_head || (ent_dst[i] == np_dst[np_head]);
        fetch_tail = fetch_tail || (ent_dst[i] == np_dst[np_tail]);
      end
    end
  end

  assign tail_free = np_valid[np_tail] && !fetch_tail &&
      !(np_valid[np_head] && (np_dst[np_head] == np_dst[np_tail]));

  // A down port hands over no new packet or first send of a node that is being fetched again
  a_fetch_holds_node :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (own_down && rd_go && !(rd_from_rt && !rt_first)) |-> !fetch_rd);

  // A fetch holds no packet of another node: with the older new packet held for its node, the
  // younger one to a node that is not fetched goes when the hand-over path is free
  a_fetch_other_node :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (own_down && !relay_busy && !rt_valid && np_valid[np_head] && fetch_head && tail_free &&
      room && !ho_valid && !action_handoff && !rt_doomed && (np_doomed == '0)) |->
      (rd_go && !rd_from_rt && (rd_dst == np_dst[np_tail])));

endmodule

bind qtm_tx_sched qtm_tx_fetch_checker u_fetch_checker (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .relay_fetch(relay_fetch_i),
    .ent_dst(ent_dst_i),
    .own_down(own_down_i),
    .relay_busy(relay_busy_i),
    .rd_go(rd_go_o),
    .rd_from_rt(u_queue.rd_from_rt),
    .rd_dst(u_queue.rd_pkt.hdr.dst),
    .rt_valid(u_queue.rt_valid_q),
    .rt_first(u_queue.rt_first_q),
    .np_valid(u_queue.np_valid_q),
    .np_dst(np_dst_o),
    .np_head(u_queue.np_head),
    .room(u_queue.room_i),
    .ho_valid(u_queue.ho_valid_q),
    .action_handoff(u_queue.action_handoff_i),
    .rt_doomed(u_queue.rt_doomed),
    .np_doomed(u_queue.np_doomed)
);
