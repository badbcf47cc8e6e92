// ACK matching, sends and entry retirement

module qtm_tx_retire
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
#(
    parameter bit PortIndex = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    qtm_ack_rx_if.dst ack_in0,
    qtm_ack_rx_if.dst ack_in1,
    input logic room_i,

    // Entry fields
    input ent_state_e ent_state_i[TxEntries],
    input logic [NodeWidth-1:0] ent_dst_i[TxEntries],
    input logic [SeqWidth-1:0] ent_seq_i[TxEntries],
    input logic [IncWidth-1:0] ent_inc_i[TxEntries],
    input logic ent_par_i[TxEntries],
    input logic ent_acked_i[TxEntries],
    input logic ent_fail_i[TxEntries],
    input logic ent_sync_i[TxEntries],
    input logic ent_pio_i[TxEntries],
    input logic ent_read_i[TxEntries],
    input logic [TxEntries-1:0] ent_lane_i,

    // Headers scheduled on either port, drops and last beats
    input logic own_sent_i,
    input logic [TxEntryWidth-1:0] own_sent_entry_i,
    input logic handoff_sent_i,
    input logic [TxEntryWidth-1:0] handoff_sent_entry_i,
    input logic handoff_sent_drop_i,
    input logic handoff_done_i,
    input logic [TxEntryWidth-1:0] handoff_done_entry_i,
    input logic rt_drop_i,
    input logic [TxEntryWidth-1:0] rt_drop_entry_i,
    input logic np_drop_i,
    input logic [TxEntryWidth-1:0] np_drop_entry_i,
    input logic [TxEntries-1:0] rsp_drop_i,
    input logic pipe_pop_i,
    input logic pipe_live_i,
    input logic [TxEntryWidth-1:0] pipe_head_i,
    input logic relay_go_i,

    // Entries freed elsewhere, and the new packet
    input logic load_i,
    input logic queued_free_i,
    input logic [TxEntryWidth-1:0] queued_entry_i,
    input logic action_free_i,
    input logic [TxEntryWidth-1:0] action_entry_i,
    input logic failover_i,

    // Received ACKs, a cycle after the match
    output logic ack_apply_o,
    output logic ack_ok_o,
    output logic ack_sent_o,
    output logic [TxEntryWidth-1:0] ack_entry_o,
    output logic [TxEntries-1:0] ack_ahead_o,
    output logic ack_upd_o,
    output upd_rec_t ack_upd_rec_o,
    output logic ack_evt_o,
    output evt_rec_t ack_evt_rec_o,
    output logic ack_fail_report_o,
    output logic ack_overflow_o,
    output logic ack_parity_err_o,

    // Sent packets of failed destinations
    output logic reap_go_o,
    output logic [TxEntryWidth-1:0] reap_entry_o,
    output logic reap_read_fail_o,

    // Sends, drops and timer starts by entry
    output logic [TxEntries-1:0] own_sent_o,
    output logic [TxEntries-1:0] peer_sent_o,
    output logic [TxEntries-1:0] drop_o,
    output logic [TxEntries-1:0] arm_o,

    output logic [TxEntryWidth-1:0] alloc_entry_o,
    output logic [TxEntryWidth-1:0] alloc_entry_next_o,
    output logic [  TxEntryWidth:0] free_count_o
);

  // ACKs from both receivers
  qtm_tx_ack #(
      .PortIndex(PortIndex)
  ) u_ack (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ack_in0(ack_in0),
      .ack_in1(ack_in1),
      .room_i(room_i),
      .ent_state_i(ent_state_i),
      .ent_dst_i(ent_dst_i),
      .ent_seq_i(ent_seq_i),
      .ent_inc_i(ent_inc_i),
      .ent_par_i(ent_par_i),
      .ent_acked_i(ent_acked_i),
      .ent_fail_i(ent_fail_i),
      .ent_sync_i(ent_sync_i),
      .ent_pio_i(ent_pio_i),
      .ent_read_i(ent_read_i),
      .apply_o(ack_apply_o),
      .ok_o(ack_ok_o),
      .sent_o(ack_sent_o),
      .entry_o(ack_entry_o),
      .ahead_o(ack_ahead_o),
      .upd_o(ack_upd_o),
      .upd_rec_o(ack_upd_rec_o),
      .evt_o(ack_evt_o),
      .evt_rec_o(ack_evt_rec_o),
      .fail_report_o(ack_fail_report_o),
      .overflow_o(ack_overflow_o),
      .parity_err_o(ack_parity_err_o)
  );

  // Fail sent packets of a down or reset destination one a cycle, without waiting for their
  // timers. Their ACKs are stale from the moment they are marked. A sent entry that an ACK
  // retired before its destination failed is left to the action stage, which frees it without
  // counting a failure.
  logic [TxEntries-1:0] reap_hits;

  always_comb begin
    reap_go_o = 1'b0;
    reap_entry_o = '0;
    for (int unsigned i = 0; i < TxEntries; i++) begin
      reap_hits[i] = (ent_state_i[i] == EntSent) && ent_fail_i[i] && !ent_acked_i[i] &&
          !(ack_apply_o && (ack_entry_o == TxEntryWidth'(i)));
    end
    for (int unsigned i = 0; i < TxEntries; i++) begin
      if (reap_hits[i] && !reap_go_o) begin
        reap_go_o = room_i && !failover_i;
        reap_entry_o = TxEntryWidth'(i);
      end
    end
  end

  assign reap_read_fail_o = reap_go_o && ent_pio_i[reap_entry_o] && ent_read_i[reap_entry_o];

  // Start timers at the last beat, or at once where the packet cannot leave
  always_comb begin
    for (int unsigned i = 0; i < TxEntries; i++) begin
      own_sent_o[i] = own_sent_i && (own_sent_entry_i == TxEntryWidth'(i));
      peer_sent_o[i] = handoff_sent_i && (handoff_sent_entry_i == TxEntryWidth'(i));
      drop_o[i] = (rt_drop_i && (rt_drop_entry_i == TxEntryWidth'(i))) ||
          (np_drop_i && (np_drop_entry_i == TxEntryWidth'(i))) || rsp_drop_i[i];
      arm_o[i] = drop_o[i] || (peer_sent_o[i] && handoff_sent_drop_i) ||
          (pipe_pop_i && !relay_go_i && pipe_live_i && (pipe_head_i == TxEntryWidth'(i))) ||
          (handoff_done_i && (handoff_done_entry_i == TxEntryWidth'(i)) &&
          (ent_state_i[i] == EntSent) && ent_lane_i[i]);
    end
  end

  // Entry allocation, the lowest entry free in the next cycle
  qtm_tx_alloc u_alloc (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .ent_state_i(ent_state_i),
      .load_i(load_i),
      .ack_free_i(ack_apply_o && ack_sent_o),
      .ack_entry_i(ack_entry_o),
      .queued_free_i(queued_free_i),
      .queued_entry_i(queued_entry_i),
      .action_free_i(action_free_i),
      .action_entry_i(action_entry_i),
      .reap_free_i(reap_go_o),
      .reap_entry_i(reap_entry_o),
      .alloc_entry_o(alloc_entry_o),
      .alloc_entry_next_o(alloc_entry_next_o),
      .free_count_o(free_count_o)
  );

endmodule
