// Transmitter assertions

module qtm_fabric_tx_checker
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic freeze_i,
    input logic tx_tvalid,
    input logic tx_tready,
    input logic [FabDataWidth-1:0] tx_tdata,
    input logic [FabKeepWidth-1:0] tx_tkeep,
    input logic tx_tlast,
    input logic beat_valid,
    input logic advance,
    input logic beat_first,
    input logic beat_last,
    input logic beat_table,
    input logic [NodeWidth-1:0] beat_node,
    input logic [DestFails-1:0] dest_fail,
    input logic [DestFails-1:0][NodeWidth-1:0] dest_fail_node,
    input logic start_valid,
    input logic start_drop,
    input logic start_down,
    input logic [NodeWidth-1:0] start_dst,
    input logic ack_req_valid,
    input logic ack_req_ready,
    input logic handoff_valid,
    input logic handoff_ready,
    input logic handoff_withdrawn,
    input link_pkt_t handoff_pkt
);

  // A check that spans an edge also takes the sampled reset of that edge, because the disable
  // condition reads the current reset, which a one-cycle reset has already released there

  // Hold the beat while tready is low, unless a freeze withdraws it
  a_stream_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rst_ni && (tx_tvalid && !tx_tready) |=> freeze_i ||
      (tx_tvalid && $stable(
      tx_tdata
  ) && $stable(
      tx_tkeep
  ) && $stable(
      tx_tlast
  )));

  // Full beats inside a packet, a contiguous run of bytes at its end
  a_keep_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (tx_tvalid && !tx_tlast) |-> (tx_tkeep == '1));

  a_keep_contiguous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (tx_tvalid && tx_tlast) |-> (tx_tkeep != '0) &&
      ((tx_tkeep & (tx_tkeep + 1'b1)) == '0));

  // One packet at a time into the pipeline
  logic in_packet_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_packet_q <= 1'b0;
    end else if (beat_valid && advance) begin
      in_packet_q <= !beat_last;
    end
  end

  a_first_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (beat_valid && advance) |-> (beat_first == !in_packet_q));

  // Handshakes from the other units
  a_ack_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rst_ni && (ack_req_valid && !ack_req_ready) |=> ack_req_valid);

  // A handoff stays offered and unchanged until taken, unless its destination failed or an ACK
  // retired its entry meanwhile
  a_handoff_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rst_ni && (handoff_valid && !handoff_ready) |=>
      handoff_withdrawn || (handoff_valid && $stable(
      handoff_pkt
  )));

  // Count the failures of every destination, and note the count when a table packet is
  // scheduled. Its first beat may become valid on the link only while the count is unchanged,
  // and it is dropped only when the count has moved or the port is down.
  localparam int unsigned GenWidth = 8;
  localparam int unsigned StartDepth = 8;
  localparam int unsigned StartCountWidth = $clog2(StartDepth) + 1;

  logic [GenWidth-1:0] dest_gen_q[NumNodes];
  logic [GenWidth-1:0] dest_gen_next[NumNodes];
  logic [NodeWidth-1:0] start_dst_q[StartDepth];
  logic [GenWidth-1:0] start_gen_q[StartDepth];
  logic [$clog2(StartDepth)-1:0] start_head_q;
  logic [$clog2(StartDepth)-1:0] start_tail_q;
  logic [StartCountWidth-1:0] start_count_q;
  logic schedule;

  assign schedule = beat_valid && advance && beat_first && beat_table;

  always_comb begin
    dest_gen_next = dest_gen_q;
    for (int unsigned f = 0; f < DestFails; f++) begin
      if (dest_fail[f]) begin
        dest_gen_next[dest_fail_node[f]] = dest_gen_next[dest_fail_node[f]] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned n = 0; n < NumNodes; n++) begin
        dest_gen_q[n] <= '0;
      end
      start_head_q  <= '0;
      start_tail_q  <= '0;
      start_count_q <= '0;
    end else begin
      dest_gen_q <= dest_gen_next;
      if (schedule) begin
        start_dst_q[start_tail_q] <= beat_node;
        start_gen_q[start_tail_q] <= dest_gen_q[beat_node];
        start_tail_q <= start_tail_q + 1'b1;
      end
      if (start_valid) begin
        start_head_q <= start_head_q + 1'b1;
      end
      start_count_q <= start_count_q + StartCountWidth'(schedule) - StartCountWidth'(start_valid);
    end
  end

  a_start_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_valid |-> (start_count_q != '0) && (start_dst_q[start_head_q] == start_dst));

  a_start_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      schedule |-> (start_count_q < StartCountWidth'(StartDepth)) || start_valid);

  a_no_start_after_fail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (start_valid && !start_drop) |-> (start_gen_q[start_head_q] == dest_gen_next[start_dst]));

  a_drop_only_after_fail :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (start_valid && start_drop && !start_down) |->
      (start_gen_q[start_head_q] != dest_gen_next[start_dst]));

endmodule
