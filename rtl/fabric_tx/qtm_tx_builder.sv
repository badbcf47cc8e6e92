// Link scheduler and beat builder

module qtm_tx_builder
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic [NodeWidth-1:0] node_id_i,
    input logic advance_i,

    // New packet
    input logic np_valid_i,
    input logic np_pio_i,
    input link_pkt_t np_pkt_i,
    output logic np_take_o,

    // Retried packet
    input logic rt_valid_i,
    input link_pkt_t rt_pkt_i,
    output logic rt_take_o,

    // Packet of the peer table
    input logic fr_valid_i,
    input link_pkt_t fr_pkt_i,
    output logic fr_take_o,

    // Read response with a payload, and its drain
    input logic nr_valid_i,
    input logic nr_own_i,
    input logic nr_peer_i,
    input link_pkt_t nr_pkt_i,
    output logic nr_take_o,
    input logic rsp_ready_i,
    input logic rsp_busy_i,
    input logic rsp_beat_valid_i,
    input beat_t rsp_beat_i,

    // ACK to send
    input logic ack_valid_i,
    input logic [NodeWidth-1:0] ack_node_i,
    input logic [SeqWidth-1:0] ack_seq_i,
    input logic [IncWidth-1:0] ack_inc_i,
    input logic [TagWidth-1:0] ack_tag_i,
    input ack_status_e ack_status_i,
    output logic ack_pop_o,

    // Header sent for a table entry
    output logic sent_valid_o,
    output logic [TxEntryWidth-1:0] sent_entry_o,

    output logic  beat_valid_o,
    output beat_t beat_o
);

  localparam int unsigned HalfPayload = PioPayloadBytes / 2;

  // Choose the next packet at a packet boundary
  logic cont_valid_q;
  beat_t cont_beat_q;
  logic pick_np;
  logic pick_ack;
  logic pick_rt;
  logic pick_fr;
  logic pick_nr;
  link_pkt_t ack_pkt;
  link_pkt_t pkt;

  // Send at most one ACK at a boundary while another packet waits, so that a packet behind
  // others to its node waits for one ACK at each of their boundaries
  logic ack_last_q;

  always_comb begin
    pick_np  = 1'b0;
    pick_ack = 1'b0;
    pick_rt  = 1'b0;
    pick_fr  = 1'b0;
    pick_nr  = 1'b0;
    if (advance_i && !cont_valid_q && !rsp_busy_i) begin
      if (np_valid_i && np_pio_i) begin
        pick_np = 1'b1;
      end else if (ack_valid_i && !ack_last_q) begin
        pick_ack = 1'b1;
      end else if (rt_valid_i) begin
        pick_rt = 1'b1;
      end else if (fr_valid_i) begin
        pick_fr = 1'b1;
      end else if (nr_valid_i && rsp_ready_i) begin
        pick_nr = 1'b1;
      end else if (np_valid_i) begin
        pick_np = 1'b1;
      end else if (ack_valid_i) begin
        pick_ack = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ack_last_q <= 1'b0;
    end else if (pick_np || pick_ack || pick_rt || pick_fr || pick_nr) begin
      ack_last_q <= pick_ack;
    end
  end

  assign ack_pop_o = pick_ack;
  assign np_take_o = pick_np;
  assign rt_take_o = pick_rt;
  assign fr_take_o = pick_fr;
  assign nr_take_o = pick_nr;
  assign sent_valid_o = pick_np || pick_rt || (pick_nr && nr_own_i);
  always_comb begin
    if (pick_rt) begin
      sent_entry_o = rt_pkt_i.entry;
    end else if (pick_nr) begin
      sent_entry_o = nr_pkt_i.entry;
    end else begin
      sent_entry_o = np_pkt_i.entry;
    end
  end

  always_comb begin
    ack_pkt = '0;
    ack_pkt.hdr.dst = ack_node_i;
    ack_pkt.hdr.src = node_id_i;
    ack_pkt.hdr.ptype = PKT_ACK;
    ack_pkt.hdr.inc = ack_inc_i;
    ack_pkt.hdr.seq = ack_seq_i;
    ack_pkt.hdr.tag = ack_tag_i;
    ack_pkt.hdr.addr = {{(FabAddrWidth - 2) {1'b0}}, ack_status_i};
  end

  always_comb begin
    if (pick_ack) begin
      pkt = ack_pkt;
    end else if (pick_rt) begin
      pkt = rt_pkt_i;
    end else if (pick_fr) begin
      pkt = fr_pkt_i;
    end else begin
      pkt = np_pkt_i;
    end
  end

  // Build the beats of a packet of at most eight payload bytes
  logic [3:0] bytes;
  logic [PioDataWidth-1:0] payload;
  logic short_payload;
  beat_t first_beat;
  beat_t tail_beat;

  assign bytes = pkt.payload_bytes;
  assign short_payload = (bytes <= 4'(HalfPayload));

  always_comb begin
    for (int unsigned i = 0; i < PioPayloadBytes; i++) begin
      payload[8*i+:8] = (4'(i) < bytes) ? pkt.payload[8*i+:8] : 8'h00;
    end
  end

  always_comb begin
    first_beat = '0;
    first_beat.data = {payload[31:0], pkt.hdr};
    first_beat.parity = byte_parity128(first_beat.data);
    first_beat.keep = '1;
    first_beat.last = (bytes == '0);
    first_beat.first = 1'b1;
    first_beat.own_entry = pick_np || pick_rt;
    first_beat.peer_entry = pick_fr;
    first_beat.data_bytes = short_payload ? ByteCountWidth'(HeaderBytes + 32'(bytes)) :
        ByteCountWidth'(BeatBytes);
    first_beat.crc_end = short_payload;
    first_beat.crc_lanes = short_payload ? {FabKeepWidth{1'b1}} << (HeaderBytes + 32'(bytes)) : '0;
    first_beat.crc_rotate = bytes[1:0];

    tail_beat = '0;
    tail_beat.data[31:0] = payload[63:32];
    tail_beat.parity = byte_parity128(tail_beat.data);
    tail_beat.keep = ~({FabKeepWidth{1'b1}} << bytes);
    tail_beat.last = 1'b1;
    tail_beat.own_entry = pick_np || pick_rt;
    tail_beat.peer_entry = pick_fr;
    tail_beat.data_bytes = short_payload ? '0 : ByteCountWidth'(bytes - 4'(HalfPayload));
    tail_beat.crc_end = !short_payload;
    tail_beat.crc_held = short_payload;
    tail_beat.crc_lanes = tail_beat.keep & ({FabKeepWidth{1'b1}} << tail_beat.data_bytes);
    tail_beat.crc_rotate = bytes[1:0];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cont_valid_q <= 1'b0;
      cont_beat_q  <= '0;
    end else if (advance_i) begin
      if (cont_valid_q) begin
        cont_valid_q <= 1'b0;
      end else if (pick_np || pick_ack || pick_rt || pick_fr) begin
        cont_valid_q <= (bytes != '0);
        cont_beat_q  <= tail_beat;
      end
    end
  end

  // Mark every beat of a response with the table that tracks it
  logic rsp_own_q;
  logic rsp_peer_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_own_q  <= 1'b0;
      rsp_peer_q <= 1'b0;
    end else if (pick_nr) begin
      rsp_own_q  <= nr_own_i;
      rsp_peer_q <= nr_peer_i;
    end
  end

  // Take response beats from the drain
  always_comb begin
    if (pick_nr || rsp_busy_i) begin
      beat_valid_o = rsp_beat_valid_i;
      beat_o = rsp_beat_i;
      beat_o.own_entry = pick_nr ? nr_own_i : rsp_own_q;
      beat_o.peer_entry = pick_nr ? nr_peer_i : rsp_peer_q;
    end else begin
      beat_valid_o = cont_valid_q || pick_np || pick_ack || pick_rt || pick_fr;
      beat_o = cont_valid_q ? cont_beat_q : first_beat;
    end
  end

  logic unused;
  assign unused = ^{pkt.has_entry, pkt.entry, pkt.has_slot, pkt.slot, nr_pkt_i};

endmodule
