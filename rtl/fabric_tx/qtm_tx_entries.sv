// Outstanding entry state and flags

module qtm_tx_entries
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
#(
    parameter bit PortIndex = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // Sends, timeouts and relays
    input logic [TxEntries-1:0] own_sent_i,
    input logic [TxEntries-1:0] peer_sent_i,
    input logic [TxEntries-1:0] drop_i,
    input logic [TxEntries-1:0] expire_i,
    input logic relay_i,
    input logic [TxEntryWidth-1:0] relay_entry_i,
    input logic moved_i,
    input logic [TxEntryWidth-1:0] moved_entry_i,

    // Received ACKs
    input logic ack_apply_i,
    input logic ack_sent_i,
    input logic ack_ok_i,
    input logic [TxEntryWidth-1:0] ack_entry_i,

    // Action stage
    input logic action_go_i,
    input action_e action_i,
    input logic [TxEntries-1:0] action_select_i,
    input logic action_to_other_i,
    input logic action_free_i,

    // Failed packets
    input logic queued_fail_i,
    input logic [TxEntryWidth-1:0] queued_fail_entry_i,
    input logic handoff_fail_i,
    input logic [TxEntryWidth-1:0] handoff_fail_entry_i,
    input logic reap_i,
    input logic [TxEntryWidth-1:0] reap_entry_i,

    // New packet
    input logic load_i,
    input logic [TxEntryWidth-1:0] load_entry_i,
    input logic [NodeWidth-1:0] load_dst_i,
    input pkt_type_e load_type_i,
    input logic [SeqWidth-1:0] load_seq_i,
    input logic [IncWidth-1:0] load_inc_i,
    input logic load_sync_i,
    input logic load_pio_i,
    input logic load_fails_i,
    input logic load_relay_i,
    input logic load_move_i,

    // Destination notices and updates
    input logic notice_i,
    input logic [NodeWidth-1:0] notice_node_i,
    input logic notice_rebind_i,
    input logic notice_port_i,
    input logic own_upd_i,
    input logic [1:0] own_upd_op_i,
    input logic [NodeWidth-1:0] own_upd_node_i,
    input logic own_upd_port_i,
    input logic peer_upd_i,
    input logic [1:0] peer_upd_op_i,
    input logic [NodeWidth-1:0] peer_upd_node_i,
    input logic peer_upd_port_i,

    output ent_state_e ent_state_o[TxEntries],
    output ent_state_e ent_state_next_o[TxEntries],
    output logic [NodeWidth-1:0] ent_dst_o[TxEntries],
    output logic [SeqWidth-1:0] ent_seq_o[TxEntries],
    output logic [IncWidth-1:0] ent_inc_o[TxEntries],
    output logic ent_par_o[TxEntries],
    output logic ent_sync_o[TxEntries],
    output logic ent_pio_o[TxEntries],
    output logic ent_read_o[TxEntries],
    output pkt_type_e ent_type_o[TxEntries],
    output logic ent_other_o[TxEntries],
    output logic [3:0] ent_retries_o[TxEntries],
    output logic ent_acked_o[TxEntries],
    output logic ent_fail_o[TxEntries],
    output logic ent_move_o[TxEntries],
    output logic [TxEntries-1:0] ent_lane_o,
    output logic [TxEntries-1:0] ent_relay_o,
    output logic [TxEntries-1:0] ent_gen_o
);

  ent_state_e ent_state_q[TxEntries];
  ent_state_e ent_state_d[TxEntries];
  logic [NodeWidth-1:0] ent_dst_q[TxEntries];
  logic [SeqWidth-1:0] ent_seq_q[TxEntries];
  logic [IncWidth-1:0] ent_inc_q[TxEntries];
  logic ent_par_q[TxEntries];
  logic ent_sync_q[TxEntries];
  logic ent_pio_q[TxEntries];
  logic ent_read_q[TxEntries];
  pkt_type_e ent_type_q[TxEntries];
  logic ent_other_q[TxEntries];
  logic [3:0] ent_retries_q[TxEntries];
  logic ent_acked_q[TxEntries];
  logic ent_fail_q[TxEntries];
  logic ent_move_q[TxEntries];
  logic [TxEntries-1:0] ent_lane_q;
  logic [TxEntries-1:0] ent_relay_q;
  logic [TxEntries-1:0] ent_gen_q;

  // Next state of every entry
  always_comb begin
    for (int unsigned i = 0; i < TxEntries; i++) begin
      ent_state_d[i] = ent_state_q[i];
      if (own_sent_i[i] || peer_sent_i[i] || drop_i[i]) begin
        ent_state_d[i] = EntSent;
      end
      if (expire_i[i] || (relay_i && (relay_entry_i == TxEntryWidth'(i)))) begin
        ent_state_d[i] = EntRetry;
      end
      if (ack_apply_i && ack_sent_i && (ack_entry_i == TxEntryWidth'(i))) begin
        ent_state_d[i] = EntFree;
      end
      if (action_to_other_i && action_select_i[i]) begin
        ent_state_d[i] = EntQueued;
      end
      if (moved_i && (moved_entry_i == TxEntryWidth'(i))) begin
        ent_state_d[i] = EntQueued;
      end
      if (queued_fail_i && (queued_fail_entry_i == TxEntryWidth'(i))) begin
        ent_state_d[i] = EntFree;
      end
      if (action_free_i && action_select_i[i]) begin
        ent_state_d[i] = EntFree;
      end
      if (handoff_fail_i && (handoff_fail_entry_i == TxEntryWidth'(i))) begin
        ent_state_d[i] = EntFree;
      end
      if (reap_i && (reap_entry_i == TxEntryWidth'(i))) begin
        ent_state_d[i] = EntFree;
      end
      if (load_i && (load_entry_i == TxEntryWidth'(i))) begin
        ent_state_d[i] = load_relay_i ? EntRetry : EntQueued;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ent_lane_q  <= '0;
      ent_relay_q <= '0;
      ent_gen_q   <= '0;
      for (int unsigned i = 0; i < TxEntries; i++) begin
        ent_state_q[i] <= EntFree;
        ent_dst_q[i] <= '0;
        ent_seq_q[i] <= '0;
        ent_inc_q[i] <= '0;
        ent_par_q[i] <= 1'b0;
        ent_sync_q[i] <= 1'b0;
        ent_pio_q[i] <= 1'b0;
        ent_read_q[i] <= 1'b0;
        ent_type_q[i] <= PKT_NONE;
        ent_other_q[i] <= 1'b0;
        ent_retries_q[i] <= '0;
        ent_acked_q[i] <= 1'b0;
        ent_fail_q[i] <= 1'b0;
        ent_move_q[i] <= 1'b0;
      end
    end else begin
      for (int unsigned i = 0; i < TxEntries; i++) begin
        ent_state_q[i] <= ent_state_d[i];

        // Start the timer
        if (own_sent_i[i] || drop_i[i]) begin
          ent_lane_q[i] <= 1'b0;
        end
        if (peer_sent_i[i]) begin
          ent_lane_q[i] <= 1'b1;
        end

        // Count retries, restarting on the other port
        if (action_go_i && action_select_i[i]) begin
          if (action_i == ActRetry || (action_i == ActForeign && ent_other_q[i])) begin
            ent_retries_q[i] <= ent_retries_q[i] + 1'b1;
          end else if (action_i == ActForeign || action_i == ActFailover) begin
            ent_retries_q[i] <= 4'd1;
            ent_other_q[i]   <= 1'b1;
          end else if (action_i == ActRelay && !ent_other_q[i]) begin
            ent_retries_q[i] <= '0;
            ent_other_q[i]   <= 1'b1;
          end
        end
        if (moved_i && (moved_entry_i == TxEntryWidth'(i)) && !ent_other_q[i]) begin
          ent_retries_q[i] <= '0;
          ent_other_q[i]   <= 1'b1;
        end

        // Mark relays until the action stage has handed them on
        if ((relay_i && (relay_entry_i == TxEntryWidth'(i))) ||
            (load_i && load_relay_i && (load_entry_i == TxEntryWidth'(i)))) begin
          ent_relay_q[i] <= 1'b1;
        end else if (action_go_i && action_select_i[i]) begin
          ent_relay_q[i] <= 1'b0;
        end

        // Flags from ACKs that meet a queued retry
        if (ack_apply_i && !ack_sent_i && (ack_entry_i == TxEntryWidth'(i))) begin
          if (ack_ok_i) begin
            ent_acked_q[i] <= 1'b1;
          end else begin
            ent_fail_q[i] <= 1'b1;
          end
        end

        // Flags from destination updates
        if ((ent_state_q[i] != EntFree) && notice_i && (notice_node_i == ent_dst_q[i])) begin
          if (!notice_rebind_i) begin
            ent_fail_q[i] <= 1'b1;
          end else if (notice_port_i != PortIndex) begin
            ent_move_q[i] <= 1'b1;
          end
        end
        if (ent_state_q[i] != EntFree) begin
          if (own_upd_i && (own_upd_node_i == ent_dst_q[i])) begin
            if (own_upd_op_i == NodeDown) begin
              ent_fail_q[i] <= 1'b1;
            end else if ((own_upd_op_i == NodeRebind) && (own_upd_port_i != PortIndex)) begin
              ent_move_q[i] <= 1'b1;
            end
          end
          if (peer_upd_i && (peer_upd_node_i == ent_dst_q[i])) begin
            if (peer_upd_op_i == NodeDown) begin
              ent_fail_q[i] <= 1'b1;
            end else if ((peer_upd_op_i == NodeRebind) && (peer_upd_port_i != PortIndex)) begin
              ent_move_q[i] <= 1'b1;
            end
          end
        end

        if (load_i && (load_entry_i == TxEntryWidth'(i))) begin
          ent_gen_q[i] <= !ent_gen_q[i];
          ent_dst_q[i] <= load_dst_i;
          ent_seq_q[i] <= load_seq_i;
          ent_inc_q[i] <= load_inc_i;
          ent_par_q[i] <= ^{load_dst_i, load_seq_i, load_inc_i};
          ent_sync_q[i] <= load_sync_i;
          ent_pio_q[i] <= load_pio_i;
          ent_read_q[i] <= (load_type_i == PKT_READ_REQ);
          ent_type_q[i] <= load_type_i;
          ent_other_q[i] <= 1'b0;
          ent_retries_q[i] <= '0;
          ent_acked_q[i] <= 1'b0;
          ent_fail_q[i] <= load_fails_i;
          ent_move_q[i] <= load_move_i;
        end
      end
    end
  end

  assign ent_state_o = ent_state_q;
  assign ent_state_next_o = ent_state_d;
  assign ent_dst_o = ent_dst_q;
  assign ent_seq_o = ent_seq_q;
  assign ent_inc_o = ent_inc_q;
  assign ent_par_o = ent_par_q;
  assign ent_sync_o = ent_sync_q;
  assign ent_pio_o = ent_pio_q;
  assign ent_read_o = ent_read_q;
  assign ent_type_o = ent_type_q;
  assign ent_other_o = ent_other_q;
  assign ent_retries_o = ent_retries_q;
  assign ent_acked_o = ent_acked_q;
  assign ent_fail_o = ent_fail_q;
  assign ent_move_o = ent_move_q;
  assign ent_lane_o = ent_lane_q;
  assign ent_relay_o = ent_relay_q;
  assign ent_gen_o = ent_gen_q;

endmodule
