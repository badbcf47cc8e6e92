// Destination table

module qtm_tx_node
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input cfg_t cfg_i,
    input logic halt_i,
    qtm_tx_req_if.dst pio_req,
    input logic pio_valid_b_i,
    input logic pio_parity_i,
    input logic phase_i,
    input logic phase_n_i,
    output logic [1:0] pio_rail_o,
    output logic pio_ready_b_o,
    output logic pio_done_parity_o,
    qtm_tx_req_if.dst rsp_req,
    qtm_txq_if.src txq0,
    qtm_txq_if.src txq1,
    input logic [TxEntryWidth-1:0] txq0_entry_i,
    input logic [TxEntryWidth-1:0] txq1_entry_i,
    input logic [NumPorts-1:0] rsp_room_i,
    output logic [NumNodes-1:0] bound_o,
    qtm_node_upd_if.dst upd0,
    qtm_node_upd_if.dst upd1,
    qtm_node_upd_if.dst sw_upd,
    qtm_rdrsp_if.src fail,
    qtm_evt_if.src evt,
    qtm_check_if.src check
);

  localparam int unsigned WordWidth = 2 * NodeStateWidth;
  localparam int unsigned NumWords = NumNodes / 2;
  localparam int unsigned WordAddrWidth = $clog2(NumWords);
  localparam int unsigned HoldDepth = 16;
  localparam int unsigned HoldCountWidth = $clog2(HoldDepth + 1);
  localparam int unsigned HoldIndexWidth = $clog2(HoldDepth);
  localparam int unsigned RspHoldPlaces = 12;

  typedef struct packed {
    logic is_req;
    logic from_pio;  // came from pio_req, else rsp_req
    logic replay;  // head of the hold queue, tried again
    logic from_sw;  // software destination command
    logic rsp_port;  // READ_RSP: transmitter holding its reserved entry
    tx_req_t req;
    logic parity;  // even parity over req
    logic pio;
    logic [1:0] upd_op;
    logic upd_port;
    logic [NodeWidth-1:0] node;
  } node_op_t;

  typedef struct packed {
    logic from_pio;
    tx_req_t req;
    logic parity;
    logic pio;
    logic [SeqWidth-1:0] seq;
    logic [IncWidth-1:0] inc;
    logic sync;
  } txq_entry_t;

  typedef struct packed {
    logic parity;  // over seq and tag, for the voter
    logic from_pio;
    logic [SeqWidth-1:0] seq;
    logic [TagWidth-1:0] tag;
  } done_rec_t;

  // Operation select
  logic pio_valid;
  logic [NumPorts-1:0] flush_q;
  logic enabled;
  logic accept_req;
  logic replay_candidate;
  logic b_new_req;
  logic [HoldCountWidth-1:0] hold_count_q;
  logic [HoldIndexWidth-1:0] replay_ptr_q;
  logic [HoldIndexWidth-1:0] replay_index;
  logic [HoldIndexWidth-1:0] b_index_q;
  node_op_t hold_q[HoldDepth];
  logic [HoldDepth-1:0] hold_doom_q;
  logic b_valid_q;
  node_op_t b_op_q;
  node_op_t a_op;
  logic a_valid;

  // Take one read response from a slot at a time, and only while its transmitter has room to
  // take it at once, so that a response never waits in the port queues ahead of a PIO packet.
  // A response with its payload in the request is sent like a PIO packet.
  logic rsp_inflight_q;
  logic rsp_ok;
  logic rsp_places;
  logic rsp_node_held;

  // Keep four places of the hold queue for the voter, and keep a response in the comparator
  // while a request to its node waits, so that one destination holds at most one response here
  always_comb begin
    rsp_node_held = b_new_req && (b_op_q.node == rsp_req.req.dst);
    for (int unsigned i = 0; i < HoldDepth; i++) begin
      if ((HoldCountWidth'(i) < hold_count_q) && (hold_q[i].node == rsp_req.req.dst)) begin
        rsp_node_held = 1'b1;
      end
    end
  end

  assign rsp_places = (hold_count_q + HoldCountWidth'(b_new_req)) < HoldCountWidth'(RspHoldPlaces);
  assign rsp_ok = rsp_places && !rsp_node_held &&
      (!rsp_req.req.has_slot || (!rsp_inflight_q && rsp_room_i[rsp_req.port]));
  assign enabled = rst_ni && cfg_i.enable;

  // Take a software command once the last one has left the decision stage and its notice, if
  // any, is taken, so that a reset pulse never meets a rebind notice
  logic b_sw;

  assign b_sw = b_valid_q && b_op_q.from_sw;

  // Check the voter's request before it is written, and drop it on a bad code
  qtm_code_check #(
      .Width($bits(tx_req_t))
  ) u_pio_check (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .phase_i  (phase_i),
      .phase_n_i(phase_n_i),
      .valid_i  (pio_req.valid),
      .valid_b_i(pio_valid_b_i),
      .data_i   (pio_req.req),
      .parity_i (pio_parity_i),
      .valid_o  (pio_valid),
      .rail_o   (pio_rail_o)
  );

  // Take a request while the hold queue has room for it and for the one being decided
  assign b_new_req = b_valid_q && b_op_q.is_req && !b_op_q.replay;
  assign accept_req = enabled && !halt_i &&
      ((hold_count_q + HoldCountWidth'(b_new_req)) < HoldCountWidth'(HoldDepth));
  assign replay_candidate = rst_ni && !halt_i && (hold_count_q != '0) &&
      !(b_valid_q && b_op_q.replay);

  // Try the held requests in turn, so that one that waits for its own node holds no other
  assign replay_index = (HoldCountWidth'(replay_ptr_q) < hold_count_q) ? replay_ptr_q : '0;

  always_comb begin
    pio_req.ready = 1'b0;
    rsp_req.ready = 1'b0;
    upd0.ready = 1'b0;
    upd1.ready = 1'b0;
    sw_upd.ready = 1'b0;
    a_valid = 1'b0;
    a_op = '0;
    if (accept_req && pio_valid) begin
      pio_req.ready = 1'b1;
      a_valid = 1'b1;
      a_op.is_req = 1'b1;
      a_op.from_pio = 1'b1;
      a_op.req = pio_req.req;
      a_op.parity = pio_parity_i;
      a_op.pio = pio_req.pio;
      a_op.node = pio_req.req.dst;
    end else if (rst_ni && upd0.valid) begin
      upd0.ready = 1'b1;
      a_valid = 1'b1;
      a_op.upd_op = upd0.op;
      a_op.upd_port = upd0.port;
      a_op.node = upd0.node;
    end else if (rst_ni && upd1.valid) begin
      upd1.ready = 1'b1;
      a_valid = 1'b1;
      a_op.upd_op = upd1.op;
      a_op.upd_port = upd1.port;
      a_op.node = upd1.node;
    end else if (rst_ni && sw_upd.valid && (flush_q == '0) && !b_sw) begin
      sw_upd.ready = 1'b1;
      a_op.from_sw = 1'b1;
      a_valid = 1'b1;
      a_op.upd_op = sw_upd.op;
      a_op.upd_port = sw_upd.port;
      a_op.node = sw_upd.node;
    end else if (replay_candidate) begin
      a_valid = 1'b1;
      a_op = hold_q[replay_index];
      a_op.replay = 1'b1;
    end else if (accept_req && rsp_req.valid && rsp_ok) begin
      rsp_req.ready = 1'b1;
      a_valid = 1'b1;
      a_op.is_req = 1'b1;
      a_op.req = rsp_req.req;
      a_op.parity = ^rsp_req.req;
      a_op.pio = 1'b0;
      a_op.rsp_port = rsp_req.port;
      a_op.node = rsp_req.req.dst;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_op_q <= '0;
      b_index_q <= '0;
    end else begin
      b_valid_q <= a_valid;
      if (a_valid) begin
        b_op_q <= a_op;
      end
      if (replay_candidate) begin
        b_index_q <= replay_index;
      end
    end
  end

  // State table, two destinations a word
  logic [WordWidth-1:0] ram_rdata;
  logic ram_we;
  logic [WordAddrWidth-1:0] ram_waddr;
  logic [WordWidth-1:0] ram_wdata;
  logic [WordWidth-1:0] ram_wmask;
  (* keep *) logic [WordWidth-1:0] wr_mask_q;

  qtm_ram_1r1w #(
      .Width(WordWidth),
      .Depth(NumWords)
  ) u_table (
      .clk_i(clk_i),
      .re_i(a_valid),
      .raddr_i(a_op.node[NodeWidth-1:1]),
      .rdata_o(ram_rdata),
      .we_i(ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .wmask_i(ram_wmask)
  );

  // Resolve the current state
  logic [NumNodes-1:0] init_q;
  logic wr_valid_q;
  logic [NodeWidth-1:0] wr_node_q;
  node_state_t wr_state_q;
  node_state_t old_state_q;
  node_state_t raw_state;
  node_state_t fresh_state;
  node_state_t cur_state;
  logic [NodeWidth-1:0] next_node;
  logic bypass_hit_q;
  logic old_hit_q;
  logic state_parity_err;

  assign raw_state = b_op_q.node[0] ? ram_rdata[WordWidth-1:NodeStateWidth] :
      ram_rdata[NodeStateWidth-1:0];
  // The table is written a cycle after the decision, so the last two decisions bypass it. Compare
  // against the node that enters the decision stage next, so that the write register, which also
  // drives the macro's write mask, stays off the decision path.
  assign next_node = a_valid ? a_op.node : b_op_q.node;

  always_comb begin
    fresh_state = '0;
    fresh_state.inc = cfg_i.inc_base;
    fresh_state.port = b_op_q.node[0];
    fresh_state.sync_pending = 1'b1;
    fresh_state.parity = node_parity(fresh_state);
  end

  always_comb begin
    state_parity_err = 1'b0;
    if (bypass_hit_q) begin
      cur_state = wr_state_q;
    end else if (old_hit_q) begin
      cur_state = old_state_q;
    end else if (!init_q[b_op_q.node]) begin
      cur_state = fresh_state;
    end else begin
      cur_state = raw_state;
      state_parity_err = b_valid_q && (node_parity(raw_state) != raw_state.parity);
    end
  end

  // Decide
  logic [NumPorts-1:0] txq_reg_valid_q;
  txq_entry_t txq_reg_q[NumPorts];
  logic [NumPorts-1:0] txq_ready;
  logic b_req;
  logic b_fail;
  logic b_dispatch;
  logic b_wait;
  logic b_push;
  logic b_pop;
  logic b_update;
  logic b_rsp;
  logic b_target;
  logic b_pio_read;
  logic b_posted;
  logic b_report;
  logic b_doomed;
  logic node_held;
  logic pio_older;
  node_state_t next_state;
  txq_entry_t b_entry;

  assign txq_ready = {txq1.ready, txq0.ready};
  assign b_req = b_valid_q && b_op_q.is_req;

  // Keep a destination's live packets in one transmitter at a time. A packet waits while the
  // other transmitter still holds a packet to its node. A packet sent through the peer port also
  // waits for its own transmitter's packets to that node, which may be on the other link.
  logic [NumPorts-1:0] live_here;
  logic order_wait;

  assign txq0.look_node = next_node;
  assign txq1.look_node = next_node;

  // A read response goes to the table holding its reservation, also when it fails
  assign b_rsp = b_req && !b_op_q.from_pio && (b_op_q.req.ptype == PKT_READ_RSP) &&
      b_op_q.req.has_slot;
  assign b_target = b_rsp ? b_op_q.rsp_port : cur_state.port;
  // A request in the other port's register has not reached its transmitter yet, so the look-up
  // misses it
  assign order_wait = live_here[!b_target] || ((b_target != cur_state.port) && live_here[b_target]) ||
      (txq_reg_valid_q[!b_target] && (txq_reg_q[!b_target].req.dst == b_op_q.node));

  // A held request holds the later requests to its own node only. The hold queue keeps
  // acceptance order, so the entries below a tried one are older than it, and all of them are
  // older than a new request.
  logic [NodeWidth-1:0] hold_node[HoldDepth];
  logic [HoldDepth-1:0] hold_pio_read;
  logic [HoldDepth-1:0] hold_older;
  logic [NumPorts-1:0] txq_reg_pio_read;

  always_comb begin
    node_held = 1'b0;
    for (int unsigned i = 0; i < HoldDepth; i++) begin
      hold_node[i] = hold_q[i].node;
      hold_older[i] = (HoldCountWidth'(i) < hold_count_q) &&
          (!b_op_q.replay || (HoldIndexWidth'(i) < b_index_q));
      hold_pio_read[i] = (HoldCountWidth'(i) < hold_count_q) && hold_q[i].from_pio &&
          (hold_q[i].req.ptype == PKT_READ_REQ);
      if (hold_older[i] && (hold_node[i] == b_op_q.node)) begin
        node_held = 1'b1;
      end
    end
  end

  // The voter finds a remote read's entry by counting PIO reports. A write or interrupt is
  // reported at its first decision, so a PIO read waits only for an older read not yet taken.
  assign b_pio_read = b_op_q.from_pio && (b_op_q.req.ptype == PKT_READ_REQ);
  assign b_posted   = b_op_q.from_pio && !b_pio_read;
  assign b_report   = b_req && !b_op_q.replay && b_posted;

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      txq_reg_pio_read[p] = txq_reg_valid_q[p] && txq_reg_q[p].from_pio &&
          (txq_reg_q[p].req.ptype == PKT_READ_REQ);
    end
  end

  assign pio_older = (txq_reg_pio_read != '0) || ((hold_pio_read & hold_older) != '0);

  // A held request whose destination went down or was reset since it was taken fails like a
  // queued packet, also when the destination is up again when it is tried
  assign b_doomed  = b_op_q.replay && hold_doom_q[b_index_q];

  always_comb begin
    b_fail = 1'b0;
    b_dispatch = 1'b0;
    b_wait = 1'b0;
    if (b_req) begin
      if (node_held) begin
        b_wait = 1'b1;
      end else if (txq_reg_valid_q[b_target] || (b_rsp && flush_q[b_target])) begin
        // Wait for the register of the own port only
        b_wait = 1'b1;
      end else if (b_pio_read && pio_older) begin
        b_wait = 1'b1;
      end else if (cur_state.down || b_doomed) begin
        b_fail = 1'b1;
      end else if (cur_state.sync_wait || flush_q[b_target] || order_wait) begin
        b_wait = 1'b1;
      end else begin
        b_dispatch = 1'b1;
      end
    end
  end

  assign b_push = b_wait && !b_op_q.replay;

  // Waits of the request's own node, for the checker
  logic b_own_wait;

  assign b_own_wait = (b_rsp && flush_q[b_target]) ||
      (!cur_state.down && (cur_state.sync_wait || flush_q[b_target] || order_wait));

  assign b_pop = b_op_q.replay && (b_fail || b_dispatch);
  assign b_update = b_valid_q && !b_op_q.is_req;

  always_comb begin
    next_state = cur_state;
    if (b_dispatch) begin
      next_state.seq = cur_state.seq + 1'b1;
      next_state.sync_pending = 1'b0;
      next_state.sync_wait = cur_state.sync_wait | cur_state.sync_pending;
    end
    if (b_update) begin
      case (b_op_q.upd_op)
        NodeRebind: next_state.port = b_op_q.upd_port;
        NodeDown: next_state.down = 1'b1;
        NodeReset: begin
          next_state.inc = cur_state.inc + 1'b1;
          next_state.seq = '0;
          next_state.down = 1'b0;
          next_state.sync_pending = 1'b1;
          next_state.sync_wait = 1'b0;
        end
        default: next_state.sync_wait = 1'b0;
      endcase
    end
    next_state.spare  = '0;
    next_state.parity = node_parity(next_state);
  end

  always_comb begin
    b_entry.from_pio = b_op_q.from_pio;
    b_entry.req = b_op_q.req;
    b_entry.parity = b_op_q.parity;
    b_entry.pio = b_op_q.pio;
    b_entry.seq = cur_state.seq;
    b_entry.inc = cur_state.inc;
    b_entry.sync = cur_state.sync_pending;
    if (b_rsp) begin
      b_entry.req.data[RspBoundBit] = cur_state.port;
      b_entry.req.data[RspFailBit]  = b_fail;
      b_entry.parity = b_op_q.parity ^ b_op_q.req.data[RspBoundBit] ^
          b_op_q.req.data[RspFailBit] ^ cur_state.port ^ b_fail;
    end
  end

  // Write back from a register, because the macro's write setup leaves no room after the decision
  logic b_write;

  assign b_write = b_dispatch || b_update;
  assign ram_we = wr_valid_q;
  assign ram_waddr = wr_node_q[NodeWidth-1:1];
  assign ram_wdata = {wr_state_q, wr_state_q};
  assign ram_wmask = wr_mask_q;

  // Register the write mask a bit per macro pin, so that no flop drives all 64 mask pins. The
  // keep stops synthesis from joining the equal bits of each half back into one driver. The
  // mask loads every cycle because the macro reads it only with wr_valid_q.
  always_ff @(posedge clk_i) begin
    wr_mask_q <= b_op_q.node[0] ? {{NodeStateWidth{1'b1}}, {NodeStateWidth{1'b0}}} :
        {{NodeStateWidth{1'b0}}, {NodeStateWidth{1'b1}}};
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      init_q <= '0;
      wr_valid_q <= 1'b0;
      wr_node_q <= '0;
      wr_state_q <= '0;
      bypass_hit_q <= 1'b0;
      old_hit_q <= 1'b0;
      old_state_q <= '0;
    end else begin
      wr_valid_q <= b_write;
      if (b_write) begin
        wr_node_q  <= b_op_q.node;
        wr_state_q <= next_state;
      end
      bypass_hit_q <= b_write && (b_op_q.node == next_node);
      old_hit_q <= wr_valid_q && (wr_node_q == next_node);
      old_state_q <= wr_state_q;
      if (!cfg_i.enable) begin
        init_q <= '0;
      end else if (b_write) begin
        init_q[b_op_q.node] <= 1'b1;
      end
    end
  end

  // Hold queue for requests that wait on sync, order or a full port
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_count_q <= '0;
      for (int unsigned i = 0; i < HoldDepth; i++) begin
        hold_q[i] <= '0;
      end
    end else if (b_push) begin
      hold_q[hold_count_q[HoldIndexWidth-1:0]] <= b_op_q;
      hold_count_q <= hold_count_q + 1'b1;
    end else if (b_pop) begin
      for (int unsigned i = 0; i + 1 < HoldDepth; i++) begin
        if (HoldIndexWidth'(i) >= b_index_q) begin
          hold_q[i] <= hold_q[i+1];
        end
      end
      hold_count_q <= hold_count_q - 1'b1;
    end
  end

  // Count the hold queue again for the voter's second ready line, so that a
  // fault in one count or on one line shows as two different readies
  logic [HoldCountWidth-1:0] hold_count_b_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_count_b_q <= '0;
    end else if (b_push) begin
      hold_count_b_q <= hold_count_b_q + 1'b1;
    end else if (b_pop) begin
      hold_count_b_q <= hold_count_b_q - 1'b1;
    end
  end

  assign pio_ready_b_o = enabled && !halt_i && pio_valid &&
      ((hold_count_b_q + HoldCountWidth'(b_new_req)) < HoldCountWidth'(HoldDepth));

  // Mark the held requests of a destination that goes down or is reset
  logic b_doom_node;

  assign b_doom_node = b_update && ((b_op_q.upd_op == NodeDown) || (b_op_q.upd_op == NodeReset));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_doom_q <= '0;
    end else if (b_push) begin
      hold_doom_q[hold_count_q[HoldIndexWidth-1:0]] <= 1'b0;
    end else if (b_pop) begin
      for (int unsigned i = 0; i + 1 < HoldDepth; i++) begin
        if (HoldIndexWidth'(i) >= b_index_q) begin
          hold_doom_q[i] <= hold_doom_q[i+1];
        end
      end
    end else if (b_doom_node) begin
      for (int unsigned i = 0; i < HoldDepth; i++) begin
        if ((HoldCountWidth'(i) < hold_count_q) && (hold_node[i] == b_op_q.node)) begin
          hold_doom_q[i] <= 1'b1;
        end
      end
    end
  end

  // Move to the next held request after each try. A dispatched one leaves its place to the next.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      replay_ptr_q <= '0;
    end else if (b_valid_q && b_op_q.replay && !b_pop) begin
      replay_ptr_q <= b_index_q + 1'b1;
    end
  end

  // Port queues
  logic [NumPorts-1:0] b_to_port;
  assign b_to_port[0] = (b_dispatch || (b_fail && b_rsp)) && !b_target;
  assign b_to_port[1] = (b_dispatch || (b_fail && b_rsp)) && b_target;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      txq_reg_valid_q <= '0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        txq_reg_q[p] <= '0;
      end
    end else begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (b_to_port[p] && !txq_ready[p]) begin
          txq_reg_valid_q[p] <= 1'b1;
          txq_reg_q[p] <= b_entry;
        end else if (txq_ready[p]) begin
          txq_reg_valid_q[p] <= 1'b0;
        end
      end
    end
  end

  // Give a software reset of a destination to both transmitters in the cycle in which it is
  // decided, whatever waits in the queue registers. A request that waits there was decided
  // before the reset, so its transmitter loads it failed. Requests decided later see the new
  // incarnation and reach the transmitters after the pulse.
  logic b_reset;

  assign b_reset = b_update && b_op_q.from_sw &&
      ((b_op_q.upd_op == NodeReset) || (b_op_q.upd_op == NodeDown));
  assign txq0.reset_valid = b_reset;
  assign txq0.reset_node = b_op_q.node;
  assign txq1.reset_valid = b_reset;
  assign txq1.reset_node = b_op_q.node;

  // A software rebind goes to both transmitters as a notice (type PKT_NONE), behind every request
  // already queued to them, so that they retry its outstanding packets on the new port. Requests
  // dispatched later wait until the notice is taken.
  logic b_flush;
  logic [NodeWidth-1:0] flush_node_q;
  logic flush_port_q;
  txq_entry_t flush_entry;

  assign b_flush = b_update && b_op_q.from_sw && (b_op_q.upd_op == NodeRebind);

  always_comb begin
    flush_entry = '0;
    flush_entry.req.ptype = PKT_NONE;
    flush_entry.req.dst = flush_node_q;
    flush_entry.req.addr[NoticePortBit] = flush_port_q;
    flush_entry.parity = ^flush_entry.req;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flush_q <= '0;
      flush_node_q <= '0;
      flush_port_q <= 1'b0;
    end else begin
      if (b_flush) begin
        flush_node_q <= b_op_q.node;
        flush_port_q <= b_op_q.upd_port;
      end
      for (int unsigned p = 0; p < NumPorts; p++) begin
        if (b_flush) begin
          flush_q[p] <= 1'b1;
        end else if (!txq_reg_valid_q[p] && txq_ready[p]) begin
          flush_q[p] <= 1'b0;
        end
      end
    end
  end

  txq_entry_t txq_out[NumPorts];
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (txq_reg_valid_q[p]) begin
        txq_out[p] = txq_reg_q[p];
      end else if (flush_q[p]) begin
        txq_out[p] = flush_entry;
      end else begin
        txq_out[p] = b_entry;
      end
    end
  end

  assign txq0.valid = txq_reg_valid_q[0] || flush_q[0] || b_to_port[0];
  assign txq0.req   = txq_out[0].req;
  assign txq0.parity = txq_out[0].parity;
  assign txq0.pio   = txq_out[0].pio;
  assign txq0.seq   = txq_out[0].seq;
  assign txq0.inc   = txq_out[0].inc;
  assign txq0.sync  = txq_out[0].sync;
  assign txq1.valid = txq_reg_valid_q[1] || flush_q[1] || b_to_port[1];
  assign txq1.req   = txq_out[1].req;
  assign txq1.parity = txq_out[1].parity;
  assign txq1.pio   = txq_out[1].pio;
  assign txq1.seq   = txq_out[1].seq;
  assign txq1.inc   = txq_out[1].inc;
  assign txq1.sync  = txq_out[1].sync;

  // Reports and completions, with the entry each transmitter allocated. A request taken from a
  // queue register was decided before the one in the decision stage, so it goes in first.
  logic [NumPorts-1:0] txq_fire;
  logic [NumPorts-1:0] txq_took;
  logic [TxEntryWidth-1:0] txq_entry[NumPorts];
  logic [2:0] done_push;
  logic [2:0][$bits(done_rec_t)-1:0] done_data;
  logic done_valid;
  done_rec_t done_head;
  logic done_parity_err;
  logic done_overflow;
  logic [2:0] done_count;

  assign txq_fire = {txq1.valid && txq1.ready, txq0.valid && txq0.ready};
  assign txq_entry[0] = txq0_entry_i;
  assign txq_entry[1] = txq1_entry_i;

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      txq_took[p] = txq_fire[p] && (txq_out[p].req.ptype != PKT_NONE) &&
          !((txq_out[p].req.ptype == PKT_READ_RSP) && txq_out[p].req.has_slot &&
          txq_out[p].req.data[RspFailBit]);
      done_push[p] = txq_took[p] &&
          !(txq_out[p].from_pio && (txq_out[p].req.ptype != PKT_READ_REQ));
      done_data[p] = {
        ^{txq_out[p].seq, 1'(p), txq_entry[p]},
        txq_out[p].from_pio,
        txq_out[p].seq,
        1'(p),
        txq_entry[p]
      };
    end
    done_push[NumPorts] = b_report || (b_fail && !b_posted);
    done_data[NumPorts] = {
      cur_state.port ^ (^cur_state.seq),
      b_op_q.from_pio,
      cur_state.seq,
      cur_state.port,
      {(TagWidth - 1) {1'b0}}
    };
  end

  qtm_tx_fifo #(
      .Width ($bits(done_rec_t)),
      .Depth (4),
      .Writes(3)
  ) u_done_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(done_push),
      .data_i(done_data),
      .valid_o(done_valid),
      .pop_i(1'b1),
      .data_o(done_head),
      .count_o(done_count),
      .overflow_o(done_overflow),
      .parity_err_o(done_parity_err)
  );

  // The look-up sees each transmitter a cycle before the decision, so add the packet that it
  // took in that cycle
  logic [ NumPorts-1:0] took_q;
  logic [NodeWidth-1:0] took_node_q[NumPorts];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      took_q <= '0;
      for (int unsigned p = 0; p < NumPorts; p++) begin
        took_node_q[p] <= '0;
      end
    end else begin
      for (int unsigned p = 0; p < NumPorts; p++) begin
        took_q[p] <= txq_took[p];
        took_node_q[p] <= txq_out[p].req.dst;
      end
    end
  end

  always_comb begin
    live_here[0] = txq0.look_hit || (took_q[0] && (took_node_q[0] == b_op_q.node));
    live_here[1] = txq1.look_hit || (took_q[1] && (took_node_q[1] == b_op_q.node));
  end

  assign pio_req.done_valid = done_valid && done_head.from_pio;
  assign pio_req.done_seq   = done_head.seq;
  assign pio_req.done_tag   = done_head.tag;
  assign pio_done_parity_o  = done_head.parity;
  assign rsp_req.done_valid = done_valid && !done_head.from_pio;
  assign rsp_req.done_seq   = done_head.seq;
  assign rsp_req.done_tag   = done_head.tag;

  // Count the read response in flight from its acceptance to its transmit queue
  logic rsp_fire;
  assign rsp_fire = (txq_fire[0] && (txq_out[0].req.ptype == PKT_READ_RSP) &&
      txq_out[0].req.has_slot) || (txq_fire[1] && (txq_out[1].req.ptype == PKT_READ_RSP) &&
      txq_out[1].req.has_slot);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_inflight_q <= 1'b0;
    end else if (rsp_req.valid && rsp_req.ready && rsp_req.req.has_slot) begin
      rsp_inflight_q <= 1'b1;
    end else if (rsp_fire) begin
      rsp_inflight_q <= 1'b0;
    end
  end

  // Bound port of every destination, in flops beside the table for acceptance. Each group of
  // 32 destinations carries a parity bit.
  localparam int unsigned BoundGroup = 32;
  localparam int unsigned BoundGroups = NumNodes / BoundGroup;

  function automatic logic [NumNodes-1:0] initial_binding();
    logic [NumNodes-1:0] bits;
    for (int unsigned n = 0; n < NumNodes; n++) begin
      bits[n] = n[0];
    end
    return bits;
  endfunction

  localparam logic [NumNodes-1:0] InitialBinding = initial_binding();

  logic [NumNodes-1:0] bound_q;
  logic [BoundGroups-1:0] bound_par_q;
  logic bound_flip;
  logic bound_parity_err;

  assign bound_flip = b_write && (bound_q[b_op_q.node] != next_state.port);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !cfg_i.enable) begin
      bound_q <= InitialBinding;
      for (int unsigned g = 0; g < BoundGroups; g++) begin
        bound_par_q[g] <= ^InitialBinding[g*BoundGroup+:BoundGroup];
      end
    end else if (bound_flip) begin
      bound_q[b_op_q.node] <= next_state.port;
      bound_par_q[b_op_q.node[NodeWidth-1:$clog2(
          BoundGroup
      )]] <= !bound_par_q[b_op_q.node[NodeWidth-1:$clog2(
          BoundGroup
      )]];
    end
  end

  always_comb begin
    bound_parity_err = 1'b0;
    for (int unsigned g = 0; g < BoundGroups; g++) begin
      if ((^bound_q[g*BoundGroup+:BoundGroup]) != bound_par_q[g]) begin
        bound_parity_err = 1'b1;
      end
    end
  end

  assign bound_o = bound_q;

  // Failure and event reports
  logic fail_valid_q;
  logic [NodeWidth-1:0] fail_node_q;
  logic [SeqWidth-1:0] fail_seq_q;
  logic [TagWidth-1:0] fail_tag_q;
  logic fail_parity_q;
  evt_t evt_q;
  logic fatal_q;
  logic fatal_d;
  logic fatal_new;
  logic fatal_seen_q;
  logic fatal_wait_q;
  logic [23:0] fatal_info;
  logic [23:0] fatal_info_q;

  // Log the fatal event once, at the first rise of the flag after reset. A damaged entry that is
  // read again before the halt stops requests would otherwise raise the flag a second time.
  assign fatal_d   = state_parity_err || done_parity_err || done_overflow || bound_parity_err;
  assign fatal_new = fatal_d && !fatal_seen_q;

  always_comb begin
    fatal_info = '0;
    if (state_parity_err) begin
      fatal_info[NodeWidth-1:0] = b_op_q.node;
    end
    fatal_info[16] = state_parity_err;
    fatal_info[17] = done_parity_err;
    fatal_info[18] = done_overflow;
    fatal_info[19] = bound_parity_err;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fail_valid_q <= 1'b0;
      fail_node_q <= '0;
      fail_seq_q <= '0;
      fail_tag_q <= '0;
      fail_parity_q <= 1'b0;
      evt_q <= '0;
      fatal_q <= 1'b0;
      fatal_seen_q <= 1'b0;
      fatal_wait_q <= 1'b0;
      fatal_info_q <= '0;
    end else begin
      fail_valid_q <= b_fail && b_op_q.from_pio && (b_op_q.req.ptype == PKT_READ_REQ);
      if (b_fail) begin
        fail_node_q <= b_op_q.node;
        fail_seq_q <= cur_state.seq;
        fail_tag_q <= {cur_state.port, {(TagWidth - 1) {1'b0}}};
        fail_parity_q <= cur_state.port ^ (^cur_state.seq);
      end
      fatal_q <= fatal_d;
      if (fatal_new) begin
        fatal_seen_q <= 1'b1;
        fatal_info_q <= fatal_info;
      end

      // Report a failed packet first, and let the fatal event wait for a cycle without one.
      // The halt that follows the flag stops requests within a few cycles, so the wait ends.
      evt_q <= '0;
      fatal_wait_q <= (fatal_new || fatal_wait_q) && b_fail;
      if (b_fail) begin
        evt_q.valid <= 1'b1;
        evt_q.code  <= EVT_DEST_DOWN;
        evt_q.info  <= {12'd0, 1'b1, b_op_q.req.ptype, b_op_q.node};
      end else if (fatal_new) begin
        evt_q.valid <= 1'b1;
        evt_q.code  <= EVT_PARITY_FATAL;
        evt_q.info  <= fatal_info;
      end else if (fatal_wait_q) begin
        evt_q.valid <= 1'b1;
        evt_q.code  <= EVT_PARITY_FATAL;
        evt_q.info  <= fatal_info_q;
      end
    end
  end

  assign fail.valid = fail_valid_q;
  assign fail.node = fail_node_q;
  assign fail.seq = fail_seq_q;
  assign fail.tag = fail_tag_q;
  assign fail.data = '0;
  assign fail.len = '0;
  assign fail.err = 1'b1;
  assign fail.parity = fail_parity_q;

  assign evt.evt = evt_q;
  assign check.fatal = fatal_q;
  assign check.rails = 2'b01;

  logic unused;
  assign unused = ^{cfg_i, done_count, pio_req.port, b_own_wait};

endmodule
