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
    input logic ack_req_valid,
    input logic ack_req_ready,
    input logic handoff_valid,
    input logic handoff_ready,
    input logic handoff_withdrawn,
    input link_pkt_t handoff_pkt
);

  // Hold the beat while tready is low, unless a freeze withdraws it
  a_stream_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (tx_tvalid && !tx_tready) |=> freeze_i ||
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
      (ack_req_valid && !ack_req_ready) |=> ack_req_valid);

  // A handoff stays offered and unchanged until taken, unless its destination failed meanwhile
  a_handoff_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (handoff_valid && !handoff_ready) |=> handoff_withdrawn || (handoff_valid && $stable(
      handoff_pkt
  )));

endmodule
