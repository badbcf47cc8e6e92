// ACK matching assertions

module qtm_tx_ack_checker
  import qtm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [TxEntryWidth-1:0] entry,
    input logic [TxEntries-1:0] entry_hot,
    input logic apply,
    input logic ent_acked[TxEntries],
    input logic ent_fail[TxEntries]
);

  // The one-hot copy names the same entry as the index
  a_entry_hot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_hot == (TxEntries'(1) << entry));

  // An ACK is applied only to an entry that no earlier ACK or failure has retired
  a_apply_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apply |-> !ent_acked[entry] && !ent_fail[entry])
  else $error("%m: ACK applied to entry %0d, which an earlier ACK or a failure retired",
              $sampled(entry));

endmodule

bind qtm_tx_ack qtm_tx_ack_checker u_ack_checker (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .entry    (ack_q.entry),
    .entry_hot(entry_hot_q),
    .apply    (apply_o),
    .ent_acked(ent_acked_i),
    .ent_fail (ent_fail_i)
);
