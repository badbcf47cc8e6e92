// ACK matching assertions

module qtm_tx_ack_checker
  import qtm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [TxEntryWidth-1:0] entry,
    input logic [TxEntries-1:0] entry_hot
);

  // The one-hot copy names the same entry as the index
  a_entry_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_hot == (TxEntries'(1) << entry));

endmodule

bind qtm_tx_ack qtm_tx_ack_checker u_ack_checker (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .entry    (ack_q.entry),
    .entry_hot(entry_hot_q)
);
