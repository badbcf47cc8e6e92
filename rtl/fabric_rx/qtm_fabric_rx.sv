// Fabric receiver

module qtm_fabric_rx
  import qtm_pkg::*;
#(
    parameter bit PortIndex = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic halt_i,
    input logic rx_tvalid,
    output logic rx_tready,
    input logic [FabDataWidth-1:0] rx_tdata,
    input logic [FabKeepWidth-1:0] rx_tkeep,
    input logic rx_tlast,
    qtm_rx_hdr_if.src hdr,
    qtm_ack_rx_if.src ack_out,
    qtm_rx_stage_if.rx stage,
    qtm_evt_if.src evt,
    qtm_check_if.src check
);

  localparam int unsigned InDepth = 4;
  localparam int unsigned CrcLatency = 3;
  // Give the record queue room for the records waiting on the CRC, to keep line rate
  localparam int unsigned HdrDepth = CrcLatency + 2;
  localparam int unsigned HdrCountWidth = $clog2(HdrDepth + 1);
  localparam int unsigned BeatIndexWidth = 7;
  localparam int unsigned HalfIndexWidth = WordIndexWidth + 1;
  localparam int unsigned TailBytes = FabKeepWidth - HeaderBytes;
  localparam int unsigned TailWidth = 8 * TailBytes;
  localparam int unsigned HeadBytes = FabKeepWidth - TailBytes;
  localparam int unsigned HeadWidth = 8 * HeadBytes;
  localparam logic [LenWidth-1:0] MaxLen = LenWidth'(MaxPayloadBytes);
  localparam logic [LenWidth-1:0] ShortLen = LenWidth'(FabKeepWidth);
  localparam logic [LenWidth-1:0] IrqLen = LenWidth'(PioStrbWidth);
  localparam logic [HalfIndexWidth-1:0] LastHalf = '1;

  // Drop reasons in the event info
  localparam logic [3:0] DropNoSlot = 4'd1;
  localparam logic [3:0] DropHdrFull = 4'd2;

  typedef struct packed {
    logic discard;
    logic last;
    logic [FabKeepWidth-1:0] keep;
    logic [FabKeepWidth-1:0] par;
    logic [FabDataWidth-1:0] data;
  } beat_t;

  // Per-packet context, also the record waiting for the CRC
  typedef struct packed {
    pkt_hdr_t hdr;
    logic malformed;
    logic bad_dst;
    logic discard;
    logic no_resource;
    logic [3:0] drop_reason;
    logic reserved;
    logic has_slot;
    logic [SlotWidth-1:0] slot;
  } ctx_t;

  typedef struct packed {
    logic drop;
    pkt_hdr_t hdr;
    logic has_slot;
    logic [SlotWidth-1:0] slot;
    logic [FabDataWidth-1:0] data;
    logic [FabKeepWidth-1:0] par;
  } hdr_entry_t;

  // Take beats into the input FIFO with byte parity
  beat_t in_beat;
  beat_t beat;
  logic in_ready;
  logic beat_valid;
  logic beat_pop;
  logic in_parity_err;
  logic [$clog2(InDepth+1)-1:0] in_count;

  assign in_beat.discard = !cfg_i.enable || halt_i;
  assign in_beat.last = rx_tlast;
  assign in_beat.keep = rx_tkeep;
  assign in_beat.par = byte_parity128(rx_tdata);
  assign in_beat.data = rx_tdata;

  // Beats wait here while the staging port is busy, and tready falls only when all four are
  // taken, as the receiver may not hold the link for anything else
  qtm_fifo #(
      .Width($bits(beat_t)),
      .Depth(InDepth)
  ) u_in_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .in_valid_i  (rx_tvalid),
      .in_ready_o  (in_ready),
      .in_data_i   (in_beat),
      .out_valid_o (beat_valid),
      .out_ready_i (beat_pop),
      .out_data_o  (beat),
      .count_o     (in_count),
      .parity_err_o(in_parity_err)
  );

  assign rx_tready = in_ready;

  // Packet position
  logic in_packet_q;
  logic [BeatIndexWidth-1:0] beat_index_q;
  logic first;

  assign first = !in_packet_q;

  // Decode the header on the first beat
  pkt_hdr_t beat_hdr;
  logic [LenWidth-1:0] pay_len;
  logic type_bad;
  logic head_bad;
  logic head_ok;
  logic wants_slot;
  logic wants_credit;
  logic credit_ok;
  logic [HdrCountWidth-1:0] hdr_count;
  logic [2:0] reserved_q;

  assign beat_hdr = pkt_hdr_t'(beat.data[HeaderBytes*8-1:0]);
  assign pay_len = (beat_hdr.ptype == PKT_READ_REQ) ? '0 : beat_hdr.len;
  assign type_bad = !(beat_hdr.ptype inside {PKT_WRITE, PKT_READ_REQ, PKT_READ_RSP, PKT_INTERRUPT,
                                             PKT_ACK});

  // Check the length range of each type
  always_comb begin
    head_bad = type_bad || (beat_hdr.rsvd != '0) || (beat_hdr.len > MaxLen);
    case (beat_hdr.ptype)
      PKT_WRITE, PKT_READ_REQ: head_bad = head_bad || (beat_hdr.len == '0);
      PKT_INTERRUPT: head_bad = head_bad || (beat_hdr.len == '0) || (beat_hdr.len > IrqLen);
      PKT_ACK: head_bad = head_bad || (beat_hdr.len != '0) || (beat_hdr.addr[1:0] == 2'd3);
      default: ;
    endcase
    head_bad = head_bad || (beat.keep != '1) || (beat.last != (pay_len == '0));
  end

  assign head_ok = !head_bad && !beat.discard && (beat_hdr.dst == cfg_i.node_id);
  assign credit_ok = (32'(hdr_count) + 32'(reserved_q)) < HdrDepth;
  assign wants_credit = head_ok && (beat_hdr.ptype != PKT_ACK);
  assign wants_slot = wants_credit && (pay_len > ShortLen);

  // Check the beat count and keep against the length
  logic [BeatIndexWidth-1:0] last_index_q;
  logic [FabKeepWidth-1:0] last_keep_q;
  logic [BeatIndexWidth-1:0] last_index_d;
  logic [FabKeepWidth-1:0] last_keep_d;
  logic at_end;
  logic body_bad;

  assign last_index_d = BeatIndexWidth'((32'(pay_len) + 32'd15) >> 4);
  assign last_keep_d = (pay_len[3:0] == '0) ? '1 : FabKeepWidth'((17'd1 << pay_len[3:0]) - 17'd1);
  assign at_end = (beat_index_q == last_index_q);
  assign body_bad = (beat.last != at_end) || (beat.keep != (at_end ? last_keep_q : '1));

  // Build the next context
  ctx_t ctx_q;
  ctx_t ctx_d;
  logic slot_take;

  assign slot_take = first && wants_slot && credit_ok && stage.slot_valid;

  always_comb begin
    ctx_d = ctx_q;
    if (first) begin
      ctx_d.hdr = beat_hdr;
      ctx_d.malformed = head_bad;
      ctx_d.bad_dst = beat_hdr.dst != cfg_i.node_id;
      ctx_d.discard = beat.discard;
      ctx_d.no_resource = wants_credit && !(credit_ok && (!wants_slot || stage.slot_valid));
      ctx_d.drop_reason = credit_ok ? DropNoSlot : DropHdrFull;
      ctx_d.reserved = wants_credit && credit_ok && (!wants_slot || stage.slot_valid);
      ctx_d.has_slot = slot_take;
      ctx_d.slot = stage.slot;
    end else begin
      ctx_d.malformed = ctx_q.malformed || body_bad;
      ctx_d.discard   = ctx_q.discard || beat.discard;
    end
  end

  // Hold the tail lanes of each beat for the next half-word
  logic [TailWidth-1:0] tail_q;
  logic [TailBytes-1:0] tail_par_q;
  logic [FabDataWidth-1:0] half_data;
  logic [FabKeepWidth-1:0] half_par;
  logic [FabDataWidth-1:0] short_data_q;
  logic [FabKeepWidth-1:0] short_par_q;
  logic [FabDataWidth-1:0] short_data_d;
  logic [FabKeepWidth-1:0] short_par_d;
  logic [HalfIndexWidth-1:0] half_index;

  assign half_data = {beat.data[HeadWidth-1:0], tail_q};
  assign half_par = {beat.par[HeadBytes-1:0], tail_par_q};
  assign half_index = (beat_index_q > BeatIndexWidth'(LastHalf) + 1'b1) ? LastHalf :
      HalfIndexWidth'(beat_index_q - 1'b1);

  always_comb begin
    short_data_d = short_data_q;
    short_par_d  = short_par_q;
    if (first) begin
      short_data_d = '0;
      short_par_d  = '0;
    end else if (beat_index_q == BeatIndexWidth'(1)) begin
      short_data_d = half_data;
      short_par_d  = half_par;
    end
  end

  // Stage payload half-words of slot packets
  assign stage.hw_valid = beat_valid && in_packet_q && ctx_q.has_slot;
  assign stage.hw_slot = ctx_q.slot;
  assign stage.hw_index = half_index;
  assign stage.hw_data = half_data;
  assign stage.hw_par = half_par;
  assign stage.hw_last = beat.last;
  assign stage.slot_take = beat_pop && slot_take;

  assign beat_pop = beat_valid && !(stage.hw_valid && !stage.hw_ready);

  // Advance the packet position
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_packet_q  <= 1'b0;
      beat_index_q <= '0;
    end else if (beat_pop) begin
      in_packet_q <= !beat.last;
      beat_index_q <= first ? BeatIndexWidth'(1) :
          ((beat_index_q == '1) ? beat_index_q : beat_index_q + 1'b1);
    end
  end

  // The context is read only inside a packet, which in_packet_q qualifies
  always_ff @(posedge clk_i) begin
    if (beat_pop) begin
      ctx_q <= ctx_d;
      tail_q <= beat.data[FabDataWidth-1:HeadWidth];
      tail_par_q <= beat.par[FabKeepWidth-1:HeadBytes];
      short_data_q <= short_data_d;
      short_par_q <= short_par_d;
      if (first) begin
        last_index_q <= last_index_d;
        last_keep_q  <= last_keep_d;
      end
    end
  end

  // Check the CRC over header, payload and CRC
  logic crc_valid;
  logic [31:0] crc;
  logic crc_gap;

  qtm_crc32 u_crc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(beat_pop),
      .first_i(first),
      .last_i (beat.last),
      .data_i (beat.data),
      .keep_i (beat.keep),
      .valid_o(crc_valid),
      .crc_o  (crc),
      .gap_o  (crc_gap)
  );

  // Hold the packet record until its CRC is known
  logic [CrcLatency-1:0] rec_valid_q;
  ctx_t rec_q[CrcLatency];
  logic [FabDataWidth-1:0] rec_data_q[CrcLatency];
  logic [FabKeepWidth-1:0] rec_par_q[CrcLatency];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rec_valid_q <= '0;
    end else begin
      rec_valid_q <= {rec_valid_q[CrcLatency-2:0], beat_pop && beat.last};
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_pop && beat.last) begin
      rec_q[0] <= ctx_d;
      rec_data_q[0] <= short_data_d;
      rec_par_q[0] <= short_par_d;
    end
    for (int i = 1; i < CrcLatency; i++) begin
      if (rec_valid_q[i-1]) begin
        rec_q[i] <= rec_q[i-1];
        rec_data_q[i] <= rec_data_q[i-1];
        rec_par_q[i] <= rec_par_q[i-1];
      end
    end
  end

  // Decide at the CRC
  localparam logic [31:0] CrcResidue = 32'h2144_DF1C;

  ctx_t rec;
  logic rec_valid;
  logic crc_bad;
  logic shut;
  logic clean;
  logic to_ack;
  logic to_hdr;
  logic hdr_push;
  hdr_entry_t hdr_in;
  evt_t evt_d;

  assign rec = rec_q[CrcLatency-1];
  assign rec_valid = rec_valid_q[CrcLatency-1];
  assign crc_bad = !crc_valid || (crc != CrcResidue);
  assign shut = rec.discard || !cfg_i.enable || halt_i;
  assign clean = !shut && !crc_bad && !rec.malformed && !rec.bad_dst;
  assign to_ack = clean && (rec.hdr.ptype == PKT_ACK);
  assign to_hdr = clean && !rec.no_resource && (rec.hdr.ptype != PKT_ACK);
  assign hdr_push = rec_valid && (to_hdr || rec.has_slot);

  assign hdr_in.drop = !to_hdr;
  assign hdr_in.hdr = rec.hdr;
  assign hdr_in.has_slot = rec.has_slot;
  assign hdr_in.slot = rec.slot;
  assign hdr_in.data = rec_data_q[CrcLatency-1];
  assign hdr_in.par = rec_par_q[CrcLatency-1];

  always_comb begin
    evt_d = '0;
    evt_d.info = {rec.drop_reason, PortIndex, rec.hdr.ptype, rec.hdr.dst, rec.hdr.src};
    if (rec_valid && !shut) begin
      evt_d.valid = 1'b1;

      // A gap in the marked bytes leaves no CRC to check, so it is malformed ahead of the CRC
      if (crc_gap) begin
        evt_d.code = EVT_MALFORMED;
      end else if (crc_bad) begin
        evt_d.code = EVT_CRC;
      end else if (rec.malformed) begin
        evt_d.code = EVT_MALFORMED;
      end else if (rec.bad_dst) begin
        evt_d.code = EVT_BAD_DST;
      end else if (rec.no_resource) begin
        evt_d.code = EVT_RX_DROP;
      end else begin
        evt_d.valid = 1'b0;
      end
    end
  end

  // Release reservations at the decision
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + 3'(beat_pop && ctx_d.reserved && first) -
          3'(rec_valid && rec.reserved);
    end
  end

  // Forward received ACKs to both transmitters
  logic ack_valid_q;
  logic [NodeWidth-1:0] ack_node_q;
  logic [SeqWidth-1:0] ack_seq_q;
  logic [IncWidth-1:0] ack_inc_q;
  logic [TagWidth-1:0] ack_tag_q;
  ack_status_e ack_status_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ack_valid_q <= 1'b0;
    end else begin
      ack_valid_q <= rec_valid && to_ack;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_valid && to_ack) begin
      ack_node_q <= rec.hdr.src;
      ack_seq_q <= rec.hdr.seq;
      ack_inc_q <= rec.hdr.inc;
      ack_tag_q <= rec.hdr.tag;
      ack_status_q <= ack_status_e'(rec.hdr.addr[1:0]);
    end
  end

  assign ack_out.valid = ack_valid_q;
  assign ack_out.node = ack_node_q;
  assign ack_out.seq = ack_seq_q;
  assign ack_out.inc = ack_inc_q;
  assign ack_out.tag = ack_tag_q;
  assign ack_out.status = ack_status_q;

  // Queue records for acceptance and slot release
  localparam int unsigned DoneCountWidth = 4;

  hdr_entry_t head;
  logic head_valid;
  logic head_pop;
  logic head_staged;
  logic hdr_parity_err;
  logic [DoneCountWidth-1:0] done_count_q;
  logic hdr_room;

  qtm_fifo #(
      .Width($bits(hdr_entry_t)),
      .Depth(HdrDepth)
  ) u_hdr_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .in_valid_i  (hdr_push),
      .in_ready_o  (hdr_room),
      .in_data_i   (hdr_in),
      .out_valid_o (head_valid),
      .out_ready_i (head_pop),
      .out_data_o  (head),
      .count_o     (hdr_count),
      .parity_err_o(hdr_parity_err)
  );

  // A staged packet waits until its last word is in the buffer
  hdr_entry_t out_entry;
  logic out_valid;
  logic out_ready;

  assign head_staged = !head.has_slot || (done_count_q != '0);
  assign out_valid = head_valid && !head.drop && head_staged;
  assign stage.free_valid = head_valid && head.drop && head_staged;
  assign stage.free_slot = head.slot;
  assign head_pop = (out_valid && out_ready) || (stage.free_valid && stage.free_ready);

  // Register the record toward acceptance, whose ready comes from across the hub
  qtm_reg_slice #(
      .Width($bits(hdr_entry_t))
  ) u_hdr_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (out_valid),
      .in_ready_o (out_ready),
      .in_data_i  (head),
      .out_valid_o(hdr.valid),
      .out_ready_i(hdr.ready),
      .out_data_o (out_entry)
  );

  assign hdr.hdr = out_entry.hdr;
  assign hdr.has_slot = out_entry.has_slot;
  assign hdr.slot = out_entry.slot;
  assign hdr.data = out_entry.data;
  assign hdr.data_par = out_entry.par;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_count_q <= '0;
    end else begin
      done_count_q <= done_count_q + DoneCountWidth'(stage.done) -
          DoneCountWidth'(head_pop && head.has_slot);
    end
  end

  // Report events and faults
  evt_t evt_q;
  logic fatal_q;
  logic unused;

  // Only the node ID and the enable bit of the configuration are used here
  assign unused = ^{cfg_i, in_count, hdr_room, out_entry.drop};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      evt_q   <= '0;
      fatal_q <= 1'b0;
    end else begin
      evt_q   <= evt_d;
      fatal_q <= in_parity_err || hdr_parity_err || stage.fault;
    end
  end

  assign evt.evt = evt_q;
  assign check.rails = {1'b0, 1'b1};
  assign check.fatal = fatal_q;

endmodule
