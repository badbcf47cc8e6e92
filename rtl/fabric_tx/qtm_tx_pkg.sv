// Transmit side private definitions

package qtm_tx_pkg;
  import qtm_pkg::*;

  // Each unit uses only some of these constants
  /* verilator lint_off UNUSEDPARAM */

  localparam int unsigned BeatBytes = FabKeepWidth;
  localparam int unsigned ByteCountWidth = $clog2(BeatBytes + 1);
  localparam int unsigned PioPayloadBytes = PioDataWidth / 8;
  localparam int unsigned CrcWidth = 32;

  // Encoding of qtm_node_upd_if node_op_e
  localparam logic [1:0] NodeRebind = 2'd0;
  localparam logic [1:0] NodeDown = 2'd1;
  localparam logic [1:0] NodeReset = 2'd2;
  localparam logic [1:0] NodeSynced = 2'd3;

  // Destination state, one half of a table word
  localparam int unsigned NodeStateWidth = 32;

  typedef struct packed {
    logic [2:0] spare;
    logic parity;
    logic sync_wait;  // sync packet sent, not yet acknowledged
    logic sync_pending;  // next packet carries sync
    logic down;
    logic port;
    logic [IncWidth-1:0] inc;
    logic [SeqWidth-1:0] seq;
  } node_state_t;

  // Rebind notice on a transmit queue (type PKT_NONE): address bit of the new port
  localparam int unsigned NoticePortBit = 1;

  // READ_RSP request on a transmit queue: data bits above the slice address
  localparam int unsigned RspBoundBit = 63;  // port the destination is bound to
  localparam int unsigned RspFailBit = 62;  // destination down, release the reservation and slot

  // Destination update and event records queued for report
  localparam int unsigned ReportWrites = 4;

  typedef struct packed {
    logic [1:0] op;
    logic [NodeWidth-1:0] node;
    logic port;
  } upd_rec_t;

  typedef struct packed {
    evt_code_e   code;
    logic [23:0] info;
  } evt_rec_t;

  // Outstanding entry state
  typedef enum logic [1:0] {
    EntFree,
    EntQueued,  // waiting for its first send, or for the peer port
    EntSent,    // timer running
    EntRetry    // timer ran out, action pending
  } ent_state_e;

  // Action on an expired entry
  typedef enum logic [3:0] {
    ActFree,
    ActFail,
    ActRetry,
    ActForeign,
    ActFailover,
    ActDown,
    ActRelay,
    ActResend,
    ActFirst
  } action_e;

  // New packet registers of a transmitter
  localparam int unsigned NewPackets = 2;

  // First sends checked against resend rounds: the new packet registers, then the response
  // and retry registers
  localparam int unsigned FirstSends = NewPackets + 2;

  // ACK timeout ticks: a tick is an eighth of the timeout plus one cycle, and a timer runs out at
  // the ninth tick after its start
  localparam int unsigned TickShift = 3;
  localparam int unsigned TimerTicks = (1 << TickShift) + 1;
  localparam int unsigned TickCountWidth = $clog2(TimerTicks + 1);

  // Packets between scheduling and their last beat on one link
  localparam int unsigned LinkPipeDepth = 8;
  localparam int unsigned LinkPipeCountWidth = $clog2(LinkPipeDepth + 1);

  // Destination failures a transmitter sees in one cycle: a fail notice, and a down on either
  // transmitter
  localparam int unsigned DestFails = 3;

  // Packet ready for the link
  typedef struct packed {
    pkt_hdr_t hdr;
    logic [PioDataWidth-1:0] payload;
    logic [3:0] payload_bytes;  // 0 to 8
    logic has_entry;  // not an ACK
    logic [TxEntryWidth-1:0] entry;
    logic has_slot;  // READ_RSP payload drained from a buffer slot
    logic [SlotWidth-1:0] slot;
  } link_pkt_t;

  // One beat on its way to the output
  typedef struct packed {
    logic [FabDataWidth-1:0] data;  // CRC lanes are zero
    logic [FabKeepWidth-1:0] parity;
    logic [FabKeepWidth-1:0] keep;
    logic last;
    logic [ByteCountWidth-1:0] data_bytes;  // packet bytes ahead of the CRC in this beat
    logic first;
    logic own_entry;  // packet of this port's table
    logic peer_entry;  // packet of the peer table
    logic crc_end;  // holds the last header or payload byte
    logic [FabKeepWidth-1:0] crc_lanes;
    logic crc_held;  // CRC was computed for the previous beat
    logic [1:0] crc_rotate;
  } beat_t;

  /* verilator lint_on UNUSEDPARAM */

  // Even parity over the guarded fields; spare and parity bits are left out
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic node_parity(input node_state_t state);
    return ^{state.sync_wait, state.sync_pending, state.down, state.port, state.inc, state.seq};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Build a table packet
  function automatic link_pkt_t make_pkt(
      input logic port, input tx_req_t req, input logic [SeqWidth-1:0] seq,
      input logic [IncWidth-1:0] inc, input logic sync, input logic [TxEntryWidth-1:0] entry,
      input logic [NodeWidth-1:0] src);
    link_pkt_t pkt;
    pkt = '0;
    pkt.hdr.dst = req.dst;
    pkt.hdr.src = src;
    pkt.hdr.ptype = req.ptype;
    pkt.hdr.sync = sync;
    pkt.hdr.inc = inc;
    pkt.hdr.seq = seq;
    pkt.hdr.tag = {port, entry};
    pkt.hdr.len = req.len;
    pkt.hdr.addr = req.addr;
    pkt.payload = req.data;
    if ((req.ptype == PKT_READ_REQ) || ((req.ptype == PKT_READ_RSP) && req.has_slot)) begin
      pkt.payload_bytes = '0;
    end else if (req.len > LenWidth'(PioPayloadBytes)) begin
      pkt.payload_bytes = 4'(PioPayloadBytes);
    end else begin
      pkt.payload_bytes = req.len[3:0];
    end
    pkt.has_entry = 1'b1;
    pkt.entry = entry;
    pkt.has_slot = req.has_slot && (req.ptype == PKT_READ_RSP) && (req.len != '0);
    pkt.slot = req.slot;
    return pkt;
  endfunction

  function automatic logic pkt_parity(input link_pkt_t pkt);
    return ^pkt;
  endfunction

  // Destination of the header in a first beat
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [NodeWidth-1:0] beat_dst(input beat_t beat);
    pkt_hdr_t hdr;
    hdr = beat.data[$bits(pkt_hdr_t)-1:0];
    return hdr.dst;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Match a destination against the failures of this cycle
  function automatic logic dest_failed(input logic [DestFails-1:0] fail,
                                       input logic [DestFails-1:0][NodeWidth-1:0] fail_node,
                                       input logic [NodeWidth-1:0] dst);
    logic hit;
    hit = 1'b0;
    for (int unsigned f = 0; f < DestFails; f++) begin
      hit = hit | (fail[f] && (fail_node[f] == dst));
    end
    return hit;
  endfunction

  function automatic evt_rec_t make_evt(input evt_code_e code, input logic [23:0] info);
    evt_rec_t rec;
    rec.code = code;
    rec.info = info;
    return rec;
  endfunction

endpackage
