// Packet acceptance

module qtm_rx_accept
  import qtm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic halt_i,
    input logic [NumNodes-1:0] bound_i,
    qtm_rx_hdr_if.dst hdr0,
    qtm_rx_hdr_if.dst hdr1,
    qtm_acc_lookup_if.acc lookup,
    qtm_ack_req_if.src ack0,
    qtm_ack_req_if.src ack1,
    qtm_inb_op_if.src op,
    qtm_rdrsp_if.src rsp,
    qtm_slot_if.client slot,
    qtm_rd_credit_if.acc credit0,
    qtm_rd_credit_if.acc credit1,
    qtm_rd_open_if.src rd_open,
    qtm_evt_if.src evt,
    qtm_check_if.src check
);

  // Sequence table: two sources a word
  localparam int unsigned EntryWidth = 32;
  localparam int unsigned WordWidth = 2 * EntryWidth;
  localparam int unsigned TableDepth = NumNodes / 2;
  localparam int unsigned TableAddrWidth = $clog2(TableDepth);
  localparam logic [SeqWidth-1:0] HalfWindow = SeqWidth'(1) << (SeqWidth - 1);

  typedef enum logic [1:0] {
    SRC_UNSYNC = 2'd0,
    SRC_SYNC   = 2'd1,
    SRC_ERROR  = 2'd2
  } src_state_e;

  typedef struct packed {
    src_state_e state;
    logic [IncWidth-1:0] inc;
    logic [SeqWidth-1:0] expected;
  } src_t;

  localparam int unsigned SrcWidth = $bits(src_t);
  localparam int unsigned PadWidth = EntryWidth - SrcWidth - 1;

  typedef struct packed {
    logic [PadWidth-1:0] pad;
    logic parity;
    src_t src;
  } entry_t;

  typedef struct packed {
    logic port;
    pkt_hdr_t hdr;
    logic has_slot;
    logic [SlotWidth-1:0] slot;
    logic [FabDataWidth-1:0] data;
    logic [FabKeepWidth-1:0] par;
  } pkt_t;

  typedef enum logic [1:0] {
    ACT_DROP    = 2'd0,  // no ACK and no state change
    ACT_ANSWER  = 2'd1,  // ACK only
    ACT_DENY    = 2'd2,  // ACK DENIED, source enters the error state
    ACT_DELIVER = 2'd3   // ACK OK, sequence advances, op or response
  } action_e;

  typedef struct packed {
    action_e action;
    ack_status_e status;
    evt_code_e code;
    src_t next;
  } verdict_t;

  typedef enum logic [2:0] {
    SEQ_NEXT   = 3'd0,  // starts the stream or is the expected number
    SEQ_RESYNC = 3'd1,
    SEQ_DENIED = 3'd2,
    SEQ_DUP    = 3'd3,
    SEQ_WINDOW = 3'd4
  } seq_class_e;

  // Apply the sequence and incarnation rules to one packet
  // Only some header fields matter here, so the rest of the argument is unused
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic seq_class_e classify(input pkt_hdr_t hdr_in, input src_t state);
    logic [IncWidth-1:0] inc_ahead;
    logic [SeqWidth-1:0] behind;
    logic newer;
    logic start;
    logic same;

    inc_ahead = hdr_in.inc - state.inc;
    newer = (inc_ahead != '0) && !inc_ahead[IncWidth-1];
    start = hdr_in.sync && ((state.state == SRC_UNSYNC) || newer);
    same = (state.state != SRC_UNSYNC) && (hdr_in.inc == state.inc);
    behind = state.expected - hdr_in.seq;

    if (start) begin
      return SEQ_NEXT;
    end else if (!same) begin
      return SEQ_RESYNC;
    end else if (state.state == SRC_ERROR) begin
      return SEQ_DENIED;
    end else if (behind == '0) begin
      return SEQ_NEXT;
    end else if (behind <= HalfWindow) begin
      return SEQ_DUP;
    end
    return SEQ_WINDOW;
  endfunction

  // Add the access and type rules
  function automatic verdict_t decide(input pkt_hdr_t hdr_in, input seq_class_e seq_class,
                                      input logic acc_parity, input logic acc_allowed);
    verdict_t verdict;

    verdict.action = ACT_DROP;
    verdict.status = ACK_OK;
    verdict.code = EVT_NONE;
    verdict.next.state = SRC_SYNC;
    verdict.next.inc = hdr_in.inc;
    verdict.next.expected = hdr_in.seq + 1'b1;

    case (seq_class)
      SEQ_RESYNC: begin
        verdict.action = ACT_ANSWER;
        verdict.status = ACK_RESYNC;
        verdict.code   = EVT_RESYNC_SENT;
      end
      SEQ_DENIED: begin
        verdict.action = ACT_ANSWER;
        verdict.status = ACK_DENIED;
        verdict.code   = EVT_DENIED_SENT;
      end
      SEQ_DUP: begin
        verdict.action = ACT_ANSWER;
        verdict.code   = EVT_DUPLICATE;
      end
      SEQ_WINDOW: begin
        verdict.code = EVT_OUT_OF_WINDOW;
      end
      default: begin
        case (hdr_in.ptype)
          PKT_WRITE, PKT_READ_REQ, PKT_INTERRUPT: begin
            if (acc_parity) begin
              verdict.code = EVT_ACC_PARITY;
            end else if (!acc_allowed) begin
              verdict.action = ACT_DENY;
              verdict.status = ACK_DENIED;
              verdict.code = EVT_DENIED_SENT;
              verdict.next.state = SRC_ERROR;
            end else begin
              verdict.action = ACT_DELIVER;
            end
          end
          PKT_READ_RSP: begin
            verdict.action = ACT_DELIVER;
          end
          default: begin
            verdict.code = EVT_NO_RESOURCE;
          end
        endcase
      end
    endcase
    return verdict;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [EntryWidth-1:0] pack_entry(input src_t state);
    entry_t entry;
    entry.pad = '0;
    entry.parity = ^state;
    entry.src = state;
    return entry;
  endfunction

  // Sweep the sequence table to unsynchronized after reset
  logic sweep_done_q;
  logic [TableAddrWidth-1:0] sweep_addr_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sweep_done_q <= 1'b0;
      sweep_addr_q <= '0;
    end else if (!sweep_done_q) begin
      sweep_addr_q <= sweep_addr_q + 1'b1;
      if (sweep_addr_q == TableAddrWidth'(TableDepth - 1)) begin
        sweep_done_q <= 1'b1;
      end
    end
  end

  // Take one header a cycle, alternating between ports
  logic can_accept;
  logic pick1;
  logic take;
  logic turn_q;
  pkt_t taken;

  assign can_accept = sweep_done_q && lookup.ready;
  assign pick1 = hdr1.valid && (!hdr0.valid || turn_q);
  assign take = can_accept && (hdr0.valid || hdr1.valid);
  assign hdr0.ready = can_accept && !pick1;
  assign hdr1.ready = can_accept && pick1;

  always_comb begin
    taken.port = pick1;
    if (pick1) begin
      taken.hdr = hdr1.hdr;
      taken.has_slot = hdr1.has_slot;
      taken.slot = hdr1.slot;
      taken.data = hdr1.data;
      taken.par = hdr1.data_par;
    end else begin
      taken.hdr = hdr0.hdr;
      taken.has_slot = hdr0.has_slot;
      taken.slot = hdr0.slot;
      taken.data = hdr0.data;
      taken.par = hdr0.data_par;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      turn_q <= 1'b0;
    end else if (take) begin
      turn_q <= !pick1;
    end
  end

  // Look up the window in the same cycle
  assign lookup.req_valid = take;
  assign lookup.window = taken.hdr.addr[FabAddrWidth-1:OffsetWidth];
  assign lookup.offset = taken.hdr.addr[OffsetWidth-1:0];
  assign lookup.len = taken.hdr.len;
  assign lookup.src = taken.hdr.src;
  assign lookup.need_write = taken.hdr.ptype != PKT_READ_REQ;
  assign lookup.check_range = taken.hdr.ptype != PKT_INTERRUPT;

  // Carry the packet while the lookup runs
  logic [2:0] pipe_valid_q;
  pkt_t pipe_q[3];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[1:0], take};
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      pipe_q[0] <= taken;
    end
    if (pipe_valid_q[0]) begin
      pipe_q[1] <= pipe_q[0];
    end
    if (pipe_valid_q[1]) begin
      pipe_q[2] <= pipe_q[1];
    end
  end

  // Read the source entry two cycles before the verdict
  logic [WordWidth-1:0] table_rdata;
  logic table_we;
  logic [TableAddrWidth-1:0] table_waddr;
  logic [WordWidth-1:0] table_wdata;
  logic [WordWidth-1:0] table_wmask;
  logic w_valid_q;
  logic w2_valid_q;
  logic w3_valid_q;
  logic [NodeWidth-1:0] w_node_q;
  logic [NodeWidth-1:0] w2_node_q;
  src_t w_state_q;
  src_t w2_state_q;
  pkt_t d_pkt_q;
  verdict_t d_verdict_q;

  qtm_ram_1r1w #(
      .Width(WordWidth),
      .Depth(TableDepth)
  ) u_seq_table (
      .clk_i  (clk_i),
      .re_i   (pipe_valid_q[0]),
      .raddr_i(pipe_q[0].hdr.src[NodeWidth-1:1]),
      .rdata_o(table_rdata),
      .we_i   (table_we),
      .waddr_i(table_waddr),
      .wdata_i(table_wdata),
      .wmask_i(table_wmask)
  );

  // Classify against the stored entry and against the three updates it may miss.
  // The read sees every write but those of the last three decisions, which sit in W, W2 and
  // W3 at the verdict; the decision in the same cycle is handled by the commit select.
  entry_t stored;
  logic same_d_q;
  logic same_w_q;
  logic same_w2_q;
  logic same_w3_q;
  seq_class_e class_stored_q;
  seq_class_e class_w_q;
  seq_class_e class_w2_q;
  seq_class_e class_w3_q;
  logic entry_bad_q;

  assign stored = entry_t'(pipe_q[1].hdr.src[0] ? table_rdata[WordWidth-1:EntryWidth] :
                                                  table_rdata[EntryWidth-1:0]);

  always_ff @(posedge clk_i) begin
    if (pipe_valid_q[1]) begin
      same_d_q <= pipe_q[1].hdr.src == pipe_q[2].hdr.src;
      same_w_q <= pipe_q[1].hdr.src == d_pkt_q.hdr.src;
      same_w2_q <= pipe_q[1].hdr.src == w_node_q;
      same_w3_q <= pipe_q[1].hdr.src == w2_node_q;
      class_stored_q <= classify(pipe_q[1].hdr, stored.src);
      class_w_q <= classify(pipe_q[1].hdr, d_verdict_q.next);
      class_w2_q <= classify(pipe_q[1].hdr, w_state_q);
      class_w3_q <= classify(pipe_q[1].hdr, w2_state_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      entry_bad_q <= 1'b0;
    end else begin
      entry_bad_q <= pipe_valid_q[1] && ((^stored) || (2'(stored.src.state) == 2'd3));
    end
  end

  // Verdict stage
  pkt_t judge_pkt;
  logic judge_valid;
  seq_class_e class_current;
  seq_class_e class_after;
  logic data_bad;

  assign judge_pkt   = pipe_q[2];
  assign judge_valid = pipe_valid_q[2];

  always_comb begin
    if (w_valid_q && same_w_q) begin
      class_current = class_w_q;
    end else if (w2_valid_q && same_w2_q) begin
      class_current = class_w2_q;
    end else if (w3_valid_q && same_w3_q) begin
      class_current = class_w3_q;
    end else begin
      class_current = class_stored_q;
    end
  end

  assign data_bad = judge_valid && !judge_pkt.has_slot && (judge_pkt.hdr.len != '0) &&
      (judge_pkt.hdr.ptype inside {PKT_WRITE, PKT_READ_RSP, PKT_INTERRUPT}) &&
      (byte_parity128(
      judge_pkt.data
  ) != judge_pkt.par);

  // Commit stage registers
  logic d_valid_q;
  logic d_bound_q;
  logic [MemAddrWidth-1:0] d_addr_q;
  logic [WindowWidth-1:0] d_window_q;
  logic d_writes;
  logic d_commit;
  logic d_follows;

  assign d_writes = d_verdict_q.action inside {ACT_DENY, ACT_DELIVER};
  assign d_follows = d_valid_q && d_writes && same_d_q;

  // Classify against the state the packet ahead would leave, and pick once it commits
  assign class_after = classify(judge_pkt.hdr, d_verdict_q.next);

  // Decide both ways so that the late commit only steers the final select
  verdict_t verdict_current;
  verdict_t verdict_after;

  assign verdict_current = decide(
      judge_pkt.hdr, class_current, lookup.rsp_parity_err, lookup.rsp_allowed
  );
  assign verdict_after = decide(
      judge_pkt.hdr, class_after, lookup.rsp_parity_err, lookup.rsp_allowed
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      d_valid_q <= 1'b0;
    end else begin
      d_valid_q <= judge_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (judge_valid) begin
      d_bound_q <= bound_i[judge_pkt.hdr.src];
      d_pkt_q <= judge_pkt;
      d_verdict_q <= (d_follows && d_commit) ? verdict_after : verdict_current;
      d_addr_q <= lookup.rsp_addr;
      d_window_q <= judge_pkt.hdr.addr[FabAddrWidth-1:OffsetWidth];
    end
  end

  // Commit: advance, ACK and append in one step
  logic shut;
  logic live;
  logic need_ack;
  logic need_op;
  logic is_write;
  logic is_read;
  logic is_irq;
  logic is_rsp;
  logic ack_ready;
  logic read_ready;
  logic go;

  assign shut = !cfg_i.enable || halt_i;
  assign live = d_valid_q && !shut;
  assign need_ack = d_verdict_q.action != ACT_DROP;
  assign is_write = (d_verdict_q.action == ACT_DELIVER) && (d_pkt_q.hdr.ptype == PKT_WRITE);
  assign is_read = (d_verdict_q.action == ACT_DELIVER) && (d_pkt_q.hdr.ptype == PKT_READ_REQ);
  assign is_irq = (d_verdict_q.action == ACT_DELIVER) && (d_pkt_q.hdr.ptype == PKT_INTERRUPT);
  assign need_op = is_write || is_read || is_irq;
  assign is_rsp = (d_verdict_q.action == ACT_DELIVER) && (d_pkt_q.hdr.ptype == PKT_READ_RSP);
  assign ack_ready = d_pkt_q.port ? ack1.ready : ack0.ready;

  // A read request also needs a slot and a response entry in the transmitter bound to the
  // requester. The binding is sampled one cycle early, which only picks whose entry is held.
  assign read_ready = slot.alloc_valid && (d_bound_q ? credit1.avail : credit0.avail);

  // A read response also needs room in the inbound queue for the value it hands over
  assign go = live && (!need_ack || ack_ready) && (!(need_op || is_rsp) || op.ready) &&
      (!is_read || read_ready);
  assign d_commit = go && d_writes;

  // A request is raised only with every resource it needs ready, so it is never withdrawn.
  // The queues behind these ports must not derive ready from valid.
  assign ack0.valid = go && need_ack && !d_pkt_q.port;
  assign ack1.valid = go && need_ack && d_pkt_q.port;
  assign ack0.node = d_pkt_q.hdr.src;
  assign ack0.seq = d_pkt_q.hdr.seq;
  assign ack0.inc = d_pkt_q.hdr.inc;
  assign ack0.tag = d_pkt_q.hdr.tag;
  assign ack0.status = d_verdict_q.status;
  assign ack1.node = d_pkt_q.hdr.src;
  assign ack1.seq = d_pkt_q.hdr.seq;
  assign ack1.inc = d_pkt_q.hdr.inc;
  assign ack1.tag = d_pkt_q.hdr.tag;
  assign ack1.status = d_verdict_q.status;

  // Build ring entry bytes 0 to 13. The interrupt unit adds the index and the ring address.
  logic [PioDataWidth-1:0] irq_payload;
  logic [FabDataWidth-1:0] irq_entry;

  always_comb begin
    for (int b = 0; b < PioStrbWidth; b++) begin
      irq_payload[8*b+:8] = (LenWidth'(b) < d_pkt_q.hdr.len) ? d_pkt_q.data[8*b+:8] : 8'h00;
    end
  end

  assign irq_entry = {
    16'h0000,
    8'h00,
    d_pkt_q.hdr.src,
    16'(d_pkt_q.hdr.addr[FabAddrWidth-1:OffsetWidth]),
    8'(d_pkt_q.hdr.len),
    8'(RING_INTERRUPT),
    irq_payload
  };

  always_comb begin
    op.valid = go && need_op;
    op.op.kind = INB_WRITE;
    op.op.addr = d_addr_q;
    op.op.len = d_pkt_q.hdr.len;
    op.op.has_slot = d_pkt_q.has_slot;
    op.op.slot = d_pkt_q.slot;
    op.op.data = d_pkt_q.data;
    op.op.err = 1'b0;
    if (is_read) begin
      op.op.kind = INB_READ;
      op.op.has_slot = 1'b1;
      op.op.slot = slot.alloc_slot;
      op.op.data = '0;
    end else if (is_irq) begin
      op.op.kind = INB_IRQ;
      op.op.addr = '0;
      op.op.len = LenWidth'(RingEntryBytes);
      op.op.has_slot = 1'b0;
      op.op.slot = '0;
      op.op.data = irq_entry;
    end
  end

  // Open the read: slot, response entry and descriptor in the step that appends it
  assign slot.alloc_ready = go && is_read;
  assign credit0.take = go && is_read && !d_bound_q;
  assign credit1.take = go && is_read && d_bound_q;

  assign rd_open.valid = go && is_read;
  assign rd_open.slot = slot.alloc_slot;
  assign rd_open.node = d_pkt_q.hdr.src;
  assign rd_open.seq = d_pkt_q.hdr.seq;
  assign rd_open.tag = d_pkt_q.hdr.tag;
  assign rd_open.len = d_pkt_q.hdr.len;
  assign rd_open.addr = d_addr_q;
  assign rd_open.port = d_bound_q;

  // Keep the last three state updates for the bypass
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      w_valid_q  <= 1'b0;
      w2_valid_q <= 1'b0;
      w3_valid_q <= 1'b0;
    end else begin
      w_valid_q  <= d_commit;
      w2_valid_q <= w_valid_q;
      w3_valid_q <= w2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (d_commit) begin
      w_node_q  <= d_pkt_q.hdr.src;
      w_state_q <= d_verdict_q.next;
    end
    if (w_valid_q) begin
      w2_node_q  <= w_node_q;
      w2_state_q <= w_state_q;
    end
  end

  // Register the write port so the macro pins see flops only; the sweep shares it
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      table_we <= 1'b0;
    end else begin
      table_we <= !sweep_done_q || d_commit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!sweep_done_q) begin
      table_waddr <= sweep_addr_q;
      table_wdata <= '0;
      table_wmask <= '1;
    end else begin
      table_waddr <= d_pkt_q.hdr.src[NodeWidth-1:1];
      table_wdata <= {2{pack_entry(d_verdict_q.next)}};
      table_wmask <= d_pkt_q.hdr.src[0] ? {{EntryWidth{1'b1}}, {EntryWidth{1'b0}}} :
          {{EntryWidth{1'b0}}, {EntryWidth{1'b1}}};
    end
  end

  // Hand an accepted read response to the voter
  logic rsp_valid_q;
  logic [NodeWidth-1:0] rsp_node_q;
  logic [FabAddrWidth-1:0] rsp_addr_q;
  logic [LenWidth-1:0] rsp_len_q;
  logic [PioDataWidth-1:0] rsp_data_q;
  logic rsp_parity_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= go && is_rsp;
    end
  end

  always_ff @(posedge clk_i) begin
    if (go && is_rsp) begin
      rsp_node_q <= d_pkt_q.hdr.src;
      rsp_addr_q <= d_pkt_q.hdr.addr;
      rsp_len_q <= d_pkt_q.hdr.len;
      rsp_data_q <= d_pkt_q.data[PioDataWidth-1:0];
      rsp_parity_q <= ^{d_pkt_q.hdr.src, d_pkt_q.hdr.addr[SeqWidth-1:0],
          d_pkt_q.hdr.addr[RspTagLsb+:TagWidth], d_pkt_q.hdr.len, d_pkt_q.data[PioDataWidth-1:0],
          d_pkt_q.hdr.addr[RspErrBit]};
    end
  end

  assign rsp.valid = rsp_valid_q;
  assign rsp.node = rsp_node_q;
  assign rsp.seq = rsp_addr_q[SeqWidth-1:0];
  assign rsp.tag = rsp_addr_q[RspTagLsb+:TagWidth];
  assign rsp.len = rsp_len_q;
  assign rsp.data = rsp_data_q;
  assign rsp.err = rsp_addr_q[RspErrBit];
  assign rsp.parity = rsp_parity_q;

  // Release the slot of every packet that does not become a write op
  logic free_valid_q;
  logic [SlotWidth-1:0] free_slot_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      free_valid_q <= 1'b0;
    end else begin
      free_valid_q <= d_valid_q && d_pkt_q.has_slot && !(go && is_write);
    end
  end

  always_ff @(posedge clk_i) begin
    if (d_valid_q) begin
      free_slot_q <= d_pkt_q.slot;
    end
  end

  assign slot.free_valid = free_valid_q;
  assign slot.free_slot  = free_slot_q;

  // Log the outcome
  evt_t evt_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      evt_q <= '0;
    end else begin
      evt_q <= '0;
      evt_q.info <= {3'd0, d_pkt_q.hdr.ptype, d_pkt_q.port, d_pkt_q.hdr.src, d_window_q};
      if (live && need_ack && !go) begin
        evt_q.valid <= 1'b1;
        evt_q.code  <= EVT_NO_RESOURCE;
      end else if (live && (d_verdict_q.code != EVT_NONE)) begin
        evt_q.valid <= 1'b1;
        evt_q.code  <= d_verdict_q.code;
      end
    end
  end

  assign evt.evt = evt_q;

  // Stored state and short payloads are checked here
  logic fatal_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fatal_q <= 1'b0;
    end else begin
      fatal_q <= entry_bad_q || data_bad;
    end
  end

  assign check.rails = {1'b0, 1'b1};
  assign check.fatal = fatal_q;

  // Only the enable bit of the configuration is used here
  logic unused;

  assign unused = ^{cfg_i, lookup.rsp_valid, lookup.rsp_window, d_pkt_q.par};

endmodule
