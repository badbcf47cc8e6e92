// Reports to the destination table, the register block and the voter

module qtm_tx_notify
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
#(
    parameter bit PortIndex = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // Entry fields
    input logic [NodeWidth-1:0] ent_dst_i[TxEntries],
    input logic [SeqWidth-1:0] ent_seq_i[TxEntries],
    input pkt_type_e ent_type_i[TxEntries],

    // Received ACKs
    input logic ack_upd_i,
    input upd_rec_t ack_upd_rec_i,
    input logic ack_evt_i,
    input evt_rec_t ack_evt_rec_i,
    input logic ack_fail_i,
    input logic [TxEntryWidth-1:0] ack_entry_i,
    input logic ack_overflow_i,

    // Action stage
    input logic action_upd_i,
    input upd_rec_t action_upd_rec_i,
    input logic action_evt_i,
    input evt_rec_t action_evt_rec_i,
    input logic action_failover_i,
    input logic action_read_fail_i,
    input logic [TxEntryWidth-1:0] action_entry_i,
    input logic [NodeWidth-1:0] action_dst_i,
    input logic [SeqWidth-1:0] action_seq_i,

    // Queued packets moved or failed
    input logic rebind_i,
    input logic [NodeWidth-1:0] rebind_node_i,
    input logic queued_fail_i,
    input logic [TxEntryWidth-1:0] queued_entry_i,
    input pkt_type_e queued_type_i,
    input logic queued_read_fail_i,
    input logic handoff_fail_i,
    input logic [TxEntryWidth-1:0] handoff_entry_i,
    input pkt_type_e handoff_type_i,
    input logic [NodeWidth-1:0] handoff_dst_i,
    input logic [SeqWidth-1:0] handoff_seq_i,
    input logic handoff_read_fail_i,
    input logic reap_i,
    input logic [TxEntryWidth-1:0] reap_entry_i,
    input logic reap_read_fail_i,
    input logic stall_evt_i,

    qtm_node_upd_if.src upd,
    qtm_evt_if.src evt,
    qtm_rdrsp_if.src pio_fail,
    output logic room_o,
    output logic parity_err_o
);

  logic [ReportWrites-1:0] upd_push;
  logic [ReportWrites-1:0][$bits(upd_rec_t)-1:0] upd_data;
  logic [ReportWrites-1:0] evt_push;
  logic [ReportWrites-1:0][$bits(evt_rec_t)-1:0] evt_data;

  always_comb begin
    upd_push[0] = ack_upd_i;
    upd_data[0] = ack_upd_rec_i;
    upd_push[1] = action_upd_i;
    upd_data[1] = action_upd_rec_i;
    upd_push[2] = rebind_i;
    upd_data[2] = upd_rec_t'{op: NodeRebind, node: rebind_node_i, port: !PortIndex};

    evt_push[0] = ack_evt_i;
    evt_data[0] = ack_evt_rec_i;
    evt_push[1] = action_evt_i || queued_fail_i || handoff_fail_i;
    if (queued_fail_i) begin
      evt_data[1] =
          make_evt(EVT_DEST_DOWN, {12'd0, 1'b1, queued_type_i, ent_dst_i[queued_entry_i]});
    end else if (handoff_fail_i) begin
      evt_data[1] = make_evt(EVT_DEST_DOWN, {12'd0, 1'b1, handoff_type_i, handoff_dst_i});
    end else begin
      evt_data[1] = action_evt_rec_i;
    end
    evt_push[2] = stall_evt_i || ack_overflow_i;
    evt_data[2] = stall_evt_i ? make_evt(EVT_LINK_STALL, {23'd0, PortIndex}) :
        make_evt(EVT_NO_RESOURCE, {8'd1, 15'd0, PortIndex});

    upd_push[3] = 1'b0;
    upd_data[3] = '0;
    // The resend at a failover counts as a retry too
    evt_push[3] = reap_i || action_failover_i;
    evt_data[3] = action_failover_i ? make_evt(EVT_RETRY, {11'd0, PortIndex, 4'd0, action_dst_i}) :
        make_evt(EVT_DEST_DOWN, {12'd0, 1'b1, ent_type_i[reap_entry_i], ent_dst_i[reap_entry_i]});
  end

  // One PIO read is pending at a time, so at most one of these fails in a cycle. Read each
  // candidate's fields first and choose last, because the choice settles late.
  logic [TxEntryWidth-1:0] fail_entry;
  logic [NodeWidth-1:0] fail_node;
  logic [SeqWidth-1:0] fail_seq;

  always_comb begin
    if (action_read_fail_i) begin
      fail_entry = action_entry_i;
      fail_node  = action_dst_i;
      fail_seq   = action_seq_i;
    end else if (queued_read_fail_i) begin
      fail_entry = queued_entry_i;
      fail_node  = ent_dst_i[queued_entry_i];
      fail_seq   = ent_seq_i[queued_entry_i];
    end else if (handoff_read_fail_i) begin
      fail_entry = handoff_entry_i;
      fail_node  = handoff_dst_i;
      fail_seq   = handoff_seq_i;
    end else if (reap_read_fail_i) begin
      fail_entry = reap_entry_i;
      fail_node  = ent_dst_i[reap_entry_i];
      fail_seq   = ent_seq_i[reap_entry_i];
    end else begin
      fail_entry = ack_entry_i;
      fail_node  = ent_dst_i[ack_entry_i];
      fail_seq   = ent_seq_i[ack_entry_i];
    end
  end

  qtm_tx_report u_report (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .upd_push_i(upd_push),
      .upd_data_i(upd_data),
      .upd(upd),
      .evt_push_i(evt_push),
      .evt_data_i(evt_data),
      .evt(evt),
      .fail_valid_i(action_read_fail_i || ack_fail_i || queued_read_fail_i || handoff_read_fail_i ||
                    reap_read_fail_i),
      .fail_node_i(fail_node),
      .fail_seq_i(fail_seq),
      .fail_tag_i({PortIndex, fail_entry}),
      .pio_fail(pio_fail),
      .room_o(room_o),
      .parity_err_o(parity_err_o)
  );

endmodule
