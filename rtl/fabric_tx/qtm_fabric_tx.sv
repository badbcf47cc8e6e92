// Fabric transmitter

module qtm_fabric_tx
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
#(
    parameter bit PortIndex = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic freeze_i,
    output logic tx_tvalid,
    input logic tx_tready,
    output logic [FabDataWidth-1:0] tx_tdata,
    output logic [FabKeepWidth-1:0] tx_tkeep,
    output logic tx_tlast,
    qtm_txq_if.dst txq,
    input logic phase_i,
    input logic phase_n_i,
    output logic [1:0] txq_rail_o,
    output logic [TxEntryWidth-1:0] txq_entry_o,
    qtm_ack_req_if.dst ack_req,
    qtm_ack_rx_if.dst ack_in0,
    qtm_ack_rx_if.dst ack_in1,
    qtm_node_upd_if.src upd,
    qtm_rdrsp_if.src pio_fail,
    qtm_buf_if.client drain,
    qtm_slot_if.client slot,
    qtm_rd_credit_if.tx credit,
    qtm_replay_if.tx replay,
    output logic rsp_room_o,
    qtm_tx_handoff_if.src handoff_out,
    qtm_tx_handoff_if.dst handoff_in,
    qtm_evt_if.src evt,
    qtm_port_ctl_if.tx port_ctl,
    qtm_check_if.src check
);

  // Check each packet's parity before it enters the table, so that no beat of a bad packet
  // is built. The table sees a packet with a bad code as absent and refuses it.
  qtm_txq_if txq_checked ();
  logic txq_code_valid;
  logic txq_code_good;

  qtm_code_check #(
      .Width($bits(tx_req_t))
  ) u_txq_check (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .phase_i  (phase_i),
      .phase_n_i(phase_n_i),
      .valid_i  (txq.valid),
      .valid_b_i(txq.valid),
      .data_i   (txq.req),
      .parity_i (txq.parity),
      .valid_o  (txq_code_valid),
      .rail_o   (txq_rail_o)
  );

  assign txq_code_good = (^{txq.req, txq.parity}) == 1'b0;
  assign txq_checked.valid = txq_code_valid;
  assign txq_checked.req = txq.req;
  assign txq_checked.parity = txq.parity;
  assign txq_checked.pio = txq.pio;
  assign txq_checked.seq = txq.seq;
  assign txq_checked.inc = txq.inc;
  assign txq_checked.sync = txq.sync;
  assign txq_checked.look_node = txq.look_node;
  assign txq_checked.reset_valid = txq.reset_valid;
  assign txq_checked.reset_node = txq.reset_node;
  assign txq.ready = txq_checked.ready && txq_code_good;
  assign txq.look_hit = txq_checked.look_hit;

  localparam int unsigned AckQueueDepth = 4;
  localparam int unsigned AckQueueCountWidth = $clog2(AckQueueDepth + 1);

  typedef struct packed {
    logic [NodeWidth-1:0] node;
    logic [SeqWidth-1:0] seq;
    logic [IncWidth-1:0] inc;
    logic [TagWidth-1:0] tag;
    ack_status_e status;
  } ack_out_t;

  // ACKs waiting for the link
  logic [AckQueueCountWidth-1:0] ack_count;
  logic ack_valid;
  logic ack_pop;
  ack_out_t ack_in;
  ack_out_t ack_head;
  logic ack_parity_err;
  logic ack_overflow;

  assign ack_in = '{ack_req.node, ack_req.seq, ack_req.inc, ack_req.tag, ack_req.status};
  assign ack_req.ready = rst_ni && (ack_count != AckQueueCountWidth'(AckQueueDepth));

  qtm_tx_fifo #(
      .Width ($bits(ack_out_t)),
      .Depth (AckQueueDepth),
      .Writes(1)
  ) u_ack_out_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(ack_req.valid && ack_req.ready),
      .data_i(ack_in),
      .valid_o(ack_valid),
      .pop_i(ack_pop),
      .data_o(ack_head),
      .count_o(ack_count),
      .overflow_o(ack_overflow),
      .parity_err_o(ack_parity_err)
  );

  // Outstanding table
  logic port_down;
  logic link_dead;
  logic link_stuck;
  logic stall_evt;
  logic own_done;
  logic peer_done;
  logic np_valid;
  logic np_pio;
  link_pkt_t np_pkt;
  logic np_take;
  logic rt_valid;
  link_pkt_t rt_pkt;
  logic rt_take;
  logic fr_valid;
  link_pkt_t fr_pkt;
  logic fr_take;
  logic sent_valid;
  logic [TxEntryWidth-1:0] sent_entry;
  logic table_fatal;
  logic nr_valid;
  logic nr_own;
  logic nr_peer;
  link_pkt_t nr_pkt;
  logic nr_take;
  logic job_valid;
  logic [SlotWidth-1:0] job_slot;
  logic [LenWidth-1:0] job_len;
  logic job_take;
  logic drain_cancel;
  logic drain_cancel_free;
  logic drain_free;
  logic [SlotWidth-1:0] drain_free_slot;
  logic [TxEntryWidth:0] reserved;
  logic [TxEntryWidth:0] free_count;
  logic rsp_alloc;
  logic rsp_release;
  logic [DestFails-1:0] dest_fail;
  logic [DestFails-1:0][NodeWidth-1:0] dest_fail_node;

  qtm_tx_table #(
      .PortIndex(PortIndex)
  ) u_table (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg_i),
      .txq(txq_checked),
      .ack_in0(ack_in0),
      .ack_in1(ack_in1),
      .upd(upd),
      .pio_fail(pio_fail),
      .handoff_out(handoff_out),
      .handoff_in(handoff_in),
      .evt(evt),
      .port_down_i(port_down),
      .link_dead_i(link_dead),
      .link_stuck_i(link_stuck),
      .stall_evt_i(stall_evt),
      .own_done_i(own_done),
      .peer_done_i(peer_done),
      .np_valid_o(np_valid),
      .np_pio_o(np_pio),
      .np_pkt_o(np_pkt),
      .np_take_i(np_take),
      .rt_valid_o(rt_valid),
      .rt_pkt_o(rt_pkt),
      .rt_take_i(rt_take),
      .fr_valid_o(fr_valid),
      .fr_pkt_o(fr_pkt),
      .fr_take_i(fr_take),
      .sent_valid_i(sent_valid),
      .sent_entry_i(sent_entry),
      .nr_valid_o(nr_valid),
      .nr_own_o(nr_own),
      .nr_peer_o(nr_peer),
      .nr_pkt_o(nr_pkt),
      .nr_take_i(nr_take),
      .job_valid_o(job_valid),
      .job_slot_o(job_slot),
      .job_len_o(job_len),
      .job_take_i(job_take),
      .drain_free_i(drain_free),
      .drain_free_slot_i(drain_free_slot),
      .slot(slot),
      .replay(replay),
      .reserved_i(reserved),
      .free_count_o(free_count),
      .rsp_alloc_o(rsp_alloc),
      .rsp_release_o(rsp_release),
      .rsp_room_o(rsp_room_o),
      .drain_cancel_o(drain_cancel),
      .drain_cancel_free_o(drain_cancel_free),
      .txq_entry_o(txq_entry_o),
      .dest_fail_o(dest_fail),
      .dest_fail_node_o(dest_fail_node),
      .fatal_o(table_fatal)
  );

  // Read response reservations
  logic credit_fatal;

  qtm_tx_credit u_credit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .credit(credit),
      .free_count_i(free_count),
      .rsp_alloc_i(rsp_alloc),
      .rsp_release_i(rsp_release),
      .reserved_o(reserved),
      .fatal_o(credit_fatal)
  );

  // Read response drain
  logic  advance;
  logic  rsp_ready;
  logic  rsp_busy;
  logic  rsp_beat_valid;
  beat_t rsp_beat;

  qtm_tx_drain u_drain (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_valid_i(job_valid),
      .job_slot_i(job_slot),
      .job_len_i(job_len),
      .job_take_o(job_take),
      .cancel_i(drain_cancel),
      .cancel_free_i(drain_cancel_free),
      .ready_o(rsp_ready),
      .start_i(nr_take),
      .hdr_i(nr_pkt.hdr),
      .advance_i(advance),
      .busy_o(rsp_busy),
      .beat_valid_o(rsp_beat_valid),
      .beat_o(rsp_beat),
      .drain(drain),
      .free_valid_o(drain_free),
      .free_slot_o(drain_free_slot)
  );

  // Scheduler and beats
  logic  beat_valid;
  beat_t beat;

  qtm_tx_builder u_builder (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .node_id_i(cfg_i.node_id),
      .advance_i(advance),
      .np_valid_i(np_valid),
      .np_pio_i(np_pio),
      .np_pkt_i(np_pkt),
      .np_take_o(np_take),
      .rt_valid_i(rt_valid),
      .rt_pkt_i(rt_pkt),
      .rt_take_o(rt_take),
      .fr_valid_i(fr_valid),
      .fr_pkt_i(fr_pkt),
      .fr_take_o(fr_take),
      .nr_valid_i(nr_valid),
      .nr_own_i(nr_own),
      .nr_peer_i(nr_peer),
      .nr_pkt_i(nr_pkt),
      .nr_take_o(nr_take),
      .rsp_ready_i(rsp_ready),
      .rsp_busy_i(rsp_busy),
      .rsp_beat_valid_i(rsp_beat_valid),
      .rsp_beat_i(rsp_beat),
      .ack_valid_i(ack_valid),
      .ack_node_i(ack_head.node),
      .ack_seq_i(ack_head.seq),
      .ack_inc_i(ack_head.inc),
      .ack_tag_i(ack_head.tag),
      .ack_status_i(ack_head.status),
      .ack_pop_o(ack_pop),
      .sent_valid_o(sent_valid),
      .sent_entry_o(sent_entry),
      .beat_valid_o(beat_valid),
      .beat_o(beat)
  );

  // CRC
  logic crc_valid;
  beat_t crc_beat;
  logic [CrcWidth-1:0] crc_value;
  logic [CrcWidth-1:0] crc_held;

  qtm_tx_crc u_crc (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .advance_i(advance),
      .in_valid_i(beat_valid),
      .in_beat_i(beat),
      .out_valid_o(crc_valid),
      .out_beat_o(crc_beat),
      .out_crc_o(crc_value),
      .held_crc_o(crc_held)
  );

  // Packets whose destination failed while in the CRC stages
  logic crc_stale;
  logic gate_parity_err;

  qtm_tx_gate u_gate (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .advance_i(advance),
      .in_valid_i(beat_valid),
      .in_beat_i(beat),
      .fail_i(dest_fail),
      .fail_node_i(dest_fail_node),
      .out_stale_o(crc_stale),
      .parity_err_o(gate_parity_err)
  );

  // Output
  logic out_parity_err;

  qtm_tx_out u_out (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg_i),
      .freeze_i(freeze_i),
      .advance_o(advance),
      .in_valid_i(crc_valid),
      .in_beat_i(crc_beat),
      .in_crc_i(crc_value),
      .held_crc_i(crc_held),
      .in_stale_i(crc_stale),
      .fail_i(dest_fail),
      .fail_node_i(dest_fail_node),
      .tx_tvalid(tx_tvalid),
      .tx_tready(tx_tready),
      .tx_tdata(tx_tdata),
      .tx_tkeep(tx_tkeep),
      .tx_tlast(tx_tlast),
      .parity_err_o(out_parity_err),
      .up_req_i(port_ctl.up_req),
      .peer_down_i(handoff_in.port_down),
      .port_down_o(port_down),
      .link_dead_o(link_dead),
      .link_stuck_o(link_stuck),
      .stall_evt_o(stall_evt),
      .own_done_o(own_done),
      .peer_done_o(peer_done)
  );

  assign port_ctl.down = port_down;

  logic fatal_q;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fatal_q <= 1'b0;
    end else begin
      fatal_q <= table_fatal || out_parity_err || gate_parity_err || ack_parity_err || credit_fatal;
    end
  end

  assign check.fatal = fatal_q;
  assign check.rails = 2'b01;

  logic unused;
  assign unused = ack_overflow;

endmodule
