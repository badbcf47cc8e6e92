// Receiver assertions

module qtm_fabric_rx_checker #(
    parameter int unsigned HdrDepth = 5
) (
    input logic clk_i,
    input logic rst_ni,
    input logic rx_tvalid,
    input logic rx_tready,
    input logic [127:0] rx_tdata,
    input logic rx_tlast,
    input logic hdr_valid,
    input logic hdr_ready,
    input logic [95:0] hdr_hdr,
    input logic hw_valid,
    input logic hw_ready,
    input logic [127:0] hw_data,
    input logic free_valid,
    input logic free_ready,
    input logic [4:0] free_slot,
    input logic crc_valid,
    input logic rec_valid,
    input logic hdr_push,
    input logic hdr_room,
    input logic [2:0] reserved,
    input logic head_pop,
    input logic head_has_slot,
    input logic [3:0] done_count
);

  // Nothing is taken in reset
  assert property (@(posedge clk_i) !rst_ni |-> !rx_tready);

  // A check that spans an edge also takes the sampled reset of that edge, because the disable
  // condition reads the current reset, which a one-cycle reset has already released there

  // Stream and record handshakes hold until taken
  assume property (@(posedge clk_i) disable iff (!rst_ni) rst_ni &&
                   rx_tvalid && !rx_tready |=> rx_tvalid && $stable(
      rx_tdata
  ) && $stable(
      rx_tlast
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni &&
                   hdr_valid && !hdr_ready |=> hdr_valid && $stable(
      hdr_hdr
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni &&
                   hw_valid && !hw_ready |=> hw_valid && $stable(
      hw_data
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni &&
                   free_valid && !free_ready |=> free_valid && $stable(
      free_slot
  ));

  // The CRC result meets its packet record
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_valid == crc_valid);

  // Reservations cover every record push
  assert property (@(posedge clk_i) disable iff (!rst_ni) hdr_push |-> hdr_room);
  assert property (@(posedge clk_i) disable iff (!rst_ni) reserved <= 3'(HdrDepth));

  // A staged record leaves only after its words are written
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   head_pop && head_has_slot |-> done_count != '0);

endmodule
