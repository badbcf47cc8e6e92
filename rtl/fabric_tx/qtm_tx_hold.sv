// Hold of the peer's new packets

module qtm_tx_hold
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic own_down_i,
    input ent_state_e ent_state_i[TxEntries],
    input logic [NodeWidth-1:0] ent_dst_i[TxEntries],
    input logic ent_fail_i[TxEntries],
    input logic ent_move_i[TxEntries],
    input logic [TxEntries-1:0] ent_stuck_i,
    input logic load_i,
    input logic [TxEntryWidth-1:0] load_entry_i,

    // New packet registers of the peer
    input logic peer_load_i,
    input logic peer_load_index_i,
    input logic [NodeWidth-1:0] peer_load_dst_i,
    output logic [NewPackets-1:0] hold_o
);

  // Find the entries that must reach the peer port before its new packets to their node. These
  // are the queued and retried entries of a down port or of a destination rebound to the peer,
  // and a moved packet whose beats are stuck on this link.
  logic [TxEntries-1:0] owed;

  always_comb begin
    for (int unsigned i = 0; i < TxEntries; i++) begin
      owed[i] = !ent_fail_i[i] && (own_down_i || ent_move_i[i]) &&
          (((ent_state_i[i] == EntQueued) || (ent_state_i[i] == EntRetry)) || ent_stuck_i[i]);
    end
  end

  // Record the older entries of the destination as the peer loads a new packet. A load here
  // is younger than every new packet of the peer, so it clears its bit.
  logic [TxEntries-1:0] older_q  [NewPackets];
  logic [TxEntries-1:0] same_dst;

  always_comb begin
    for (int unsigned i = 0; i < TxEntries; i++) begin
      same_dst[i] = (ent_state_i[i] != EntFree) && (ent_dst_i[i] == peer_load_dst_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned n = 0; n < NewPackets; n++) begin
        older_q[n] <= '0;
      end
    end else begin
      for (int unsigned n = 0; n < NewPackets; n++) begin
        if (peer_load_i && (peer_load_index_i == 1'(n))) begin
          older_q[n] <= same_dst;
        end else if (load_i) begin
          older_q[n][load_entry_i] <= 1'b0;
        end
      end
    end
  end

  // Hold each register while an older entry of its node is owed
  for (genvar n = 0; n < NewPackets; n++) begin : g_hold
    assign hold_o[n] = (older_q[n] & owed) != '0;
  end

endmodule
