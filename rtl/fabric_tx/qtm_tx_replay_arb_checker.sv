// Replay arbiter assertions

module qtm_tx_replay_arb_checker
  import qtm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic tx0_valid,
    input logic tx0_ready,
    input logic tx0_port,
    input logic tx1_valid,
    input logic tx1_ready,
    input logic tx1_port,
    input logic cmp_valid,
    input logic cmp_ready,
    input logic cmp_port,
    input logic [TxEntryWidth-1:0] cmp_entry,
    input logic [MemAddrWidth-1:0] cmp_addr,
    input logic [LenWidth-1:0] cmp_len
);

  // Each transmitter names its own port
  a_tx0_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tx0_valid |-> !tx0_port);

  a_tx1_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tx1_valid |-> tx1_port);

  // A check that spans an edge also takes the sampled reset of that edge, because the disable
  // condition reads the current reset, which a one-cycle reset has already released there

  // Hold a request towards the comparator until it is taken
  a_cmp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rst_ni && (cmp_valid && !cmp_ready) |=> cmp_valid && $stable(
      {cmp_port, cmp_entry, cmp_addr, cmp_len}
  ));

  // Grant at most one side, and only one that asks
  a_one_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(tx0_ready && tx1_ready));

  // A waiting side is served before the other side is served again
  logic taken0;
  logic taken1;

  assign taken0 = tx0_valid && tx0_ready;
  assign taken1 = tx1_valid && tx1_ready;

  a_fair0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rst_ni && (tx0_valid && taken1) |=> !taken1 until taken0);

  a_fair1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rst_ni && (tx1_valid && taken0) |=> !taken0 until taken1);

  // Pass exactly the taken handshakes on
  a_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (taken0 || taken1) == (cmp_valid && cmp_ready));

endmodule
