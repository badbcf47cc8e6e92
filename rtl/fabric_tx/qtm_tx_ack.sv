// Received ACK matching

module qtm_tx_ack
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

    // Outcome, a cycle after the match
    output logic apply_o,
    output logic ok_o,
    output logic sent_o,
    output logic [TxEntryWidth-1:0] entry_o,
    output logic [TxEntries-1:0] ahead_o,
    output logic upd_o,
    output upd_rec_t upd_rec_o,
    output logic evt_o,
    output evt_rec_t evt_rec_o,
    output logic fail_report_o,
    output logic overflow_o,
    output logic parity_err_o
);

  localparam int unsigned QueueDepth = 8;
  localparam int unsigned CountWidth = $clog2(QueueDepth + 1);

  typedef struct packed {
    logic [NodeWidth-1:0] node;
    logic [SeqWidth-1:0] seq;
    logic [IncWidth-1:0] inc;
    logic [TxEntryWidth-1:0] entry;
    ack_status_e status;
  } ack_rec_t;

  // Take the ACKs for this table from both receivers
  logic [1:0][$bits(ack_rec_t)-1:0] ack_rec;
  logic [1:0] ack_push;
  logic ack_valid;
  logic ack_pop;
  ack_rec_t ack_head;
  logic queue_parity_err;
  logic [CountWidth-1:0] ack_count;

  always_comb begin
    ack_rec[0] = {
      ack_in0.node, ack_in0.seq, ack_in0.inc, ack_in0.tag[TxEntryWidth-1:0], ack_in0.status
    };
    ack_rec[1] = {
      ack_in1.node, ack_in1.seq, ack_in1.inc, ack_in1.tag[TxEntryWidth-1:0], ack_in1.status
    };
    ack_push[0] = ack_in0.valid && (ack_in0.tag[TagPortBit] == PortIndex);
    ack_push[1] = ack_in1.valid && (ack_in1.tag[TagPortBit] == PortIndex);
  end

  qtm_tx_fifo #(
      .Width ($bits(ack_rec_t)),
      .Depth (QueueDepth),
      .Writes(2)
  ) u_ack_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(ack_push),
      .data_i(ack_rec),
      .valid_o(ack_valid),
      .pop_i(ack_pop),
      .data_o(ack_head),
      .count_o(ack_count),
      .overflow_o(overflow_o),
      .parity_err_o(queue_parity_err)
  );

  // Mark the entries that an earlier ACK or a failure has retired. They wait for the action
  // stage, a packet register or the reaper to free them.
  logic [TxEntries-1:0] entry_retired;

  always_comb begin
    for (int unsigned i = 0; i < TxEntries; i++) begin
      entry_retired[i] = ent_acked_i[i] || ent_fail_i[i];
    end
  end

  // Match against the entry
  logic [TxEntryWidth-1:0] match_entry;
  logic match_live;
  logic match;
  logic match_parity_err;

  assign ack_pop = ack_valid && room_i;
  assign match_entry = ack_head.entry;
  // A late ACK also matches a packet queued to be sent again, for example a read response whose
  // replay is being fetched, so that the replay is retired instead of sent
  assign match_live = (ent_state_i[match_entry] != EntFree) && !entry_retired[match_entry];
  assign match = match_live && (ent_dst_i[match_entry] == ack_head.node) &&
      (ent_seq_i[match_entry] == ack_head.seq) && (ent_inc_i[match_entry] == ack_head.inc) &&
      (ack_head.status != ack_status_e'(2'd3));
  assign match_parity_err = ack_pop && match_live && (ent_par_i[match_entry] !=
      ^{ent_dst_i[match_entry], ent_seq_i[match_entry], ent_inc_i[match_entry]});

  logic valid_q;
  logic match_q;
  ack_rec_t ack_q;
  logic [TxEntries-1:0] entry_hot_q;
  logic parity_err_q;

  // Keep a one-hot copy of the entry. Apply and sent free an entry late in the cycle, and a
  // 32-way select on the binary index missed the clock into the entry allocation.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      match_q <= 1'b0;
      ack_q <= '0;
      entry_hot_q <= TxEntries'(1);
      parity_err_q <= 1'b0;
    end else begin
      valid_q <= ack_pop;
      parity_err_q <= match_parity_err || queue_parity_err;
      if (ack_pop) begin
        match_q <= match;
        ack_q <= ack_head;
        entry_hot_q <= TxEntries'(1) << ack_head.entry;
      end
    end
  end

  // Apply the ACK; the entry may have moved on since the match. An ACK that matched an entry
  // freed or retired in the same cycle, such as a duplicate right behind the ACK that freed it
  // or marked it acknowledged, is not applied, and counts as stale like one that never matched.
  logic stale;
  logic [TxEntries-1:0] entry_live;
  logic [TxEntries-1:0] entry_sent;

  always_comb begin
    for (int unsigned i = 0; i < TxEntries; i++) begin
      entry_live[i] = !entry_retired[i] && (ent_state_i[i] != EntFree);
      entry_sent[i] = (ent_state_i[i] == EntSent);
    end
  end

  assign entry_o = ack_q.entry;
  assign apply_o = valid_q && match_q && |(entry_hot_q & entry_live);
  assign ok_o = (ack_q.status == ACK_OK);
  assign sent_o = |(entry_hot_q & entry_sent);
  assign stale = valid_q && !apply_o;
  assign fail_report_o = apply_o && !ok_o && sent_o && ent_pio_i[entry_o] && ent_read_i[entry_o];

  // Name the entry that a matched ACK may be applied to in this cycle. The action stage waits a
  // cycle on it, so that it decides on the flags the ACK leaves. Only registers feed this, to keep
  // it off the late apply path.
  assign ahead_o = (valid_q && match_q) ? entry_hot_q : '0;

  always_comb begin
    upd_o = 1'b0;
    upd_rec_o = '{op: NodeSynced, node: ent_dst_i[entry_o], port: PortIndex};
    if (apply_o && ok_o && ent_sync_i[entry_o]) begin
      upd_o = 1'b1;
    end else if (apply_o && !ok_o) begin
      upd_o = 1'b1;
      upd_rec_o.op = NodeDown;
    end
  end

  // A queued retry that is answered this way fails, and counts, when its action comes up
  always_comb begin
    evt_o = stale || (apply_o && !ok_o && sent_o);
    if (stale) begin
      evt_rec_o.code = EVT_STALE_ACK;
      evt_rec_o.info = {4'd0, ack_q.status, ack_q.seq[3:0], PortIndex, ack_q.entry, ack_q.node};
    end else begin
      evt_rec_o.code = EVT_DEST_DOWN;
      evt_rec_o.info = {16'd0, ack_q.node};
    end
  end

  assign parity_err_o = parity_err_q;

  logic unused;
  assign unused = ^{ack_q.inc, ack_q.seq[SeqWidth-1:4], ack_count};

endmodule
