// Rendezvous and interrupt unit

module qtm_rdv_irq
  import qtm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the node ID is used here
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    qtm_member_if.view member,
    qtm_rdv_regs_if.rdv regs,

    // Inbound order
    qtm_inb_op_if.dst from_voter,
    output logic voter_ready_b_o,
    input logic voter_valid_b_i,
    input logic voter_parity_i,
    input logic phase_i,
    input logic phase_n_i,
    output logic [1:0] voter_rail_o,
    qtm_inb_op_if.dst from_accept,
    qtm_inb_op_if.src to_repl,
    qtm_ring_if.dst ring,
    input logic [NumSlices-1:0] join_start_i,
    input logic [RingIndexWidth-1:0] join_ring_skip_i,

    // Hub event sources
    input evt_t member_evt_i,
    input evt_t accept_evt_i,
    qtm_node_upd_if.mon node_upd0,
    qtm_node_upd_if.mon node_upd1,
    qtm_node_upd_if.mon node_upd_sw,

    output logic [NumSlices-1:0] irq_o,
    qtm_evt_if.src evt,
    qtm_check_if.src check
);

  localparam int unsigned IndexWidth = RingIndexWidth;
  localparam int unsigned EntryLsb = $clog2(RingEntryBytes);
  localparam int unsigned EntryBits = 8 * RingEntryBytes;
  localparam int unsigned ProposalWords = 4;
  localparam int unsigned FinalWord = ProposalWords - 1;
  localparam int unsigned BlockBeats = 8;
  localparam int unsigned BeatWidth = $clog2(BlockBeats);
  localparam int unsigned ProposalBeats = 2 * NumSlices;
  localparam int unsigned SeqWidth32 = 32;
  localparam int unsigned ReportWidth = 8;
  localparam int unsigned WindowInfoWidth = WindowWidth;
  localparam int unsigned VoteInfoMask = 'h77;

  // Ring entry byte positions
  localparam int unsigned KindByte = 8;
  localparam int unsigned CodeByte = 10;
  localparam int unsigned NodeByte = 12;
  localparam int unsigned IndexByte = 14;

  // Trailer of the rendezvous block, in its seventh beat
  localparam int unsigned TrailerSeqLsb = 0;
  localparam int unsigned TrailerLiveLsb = 32;

  // Destination updates, as qtm_node_upd_if encodes them
  localparam logic [1:0] NodeOpDown = 2'd1;
  localparam logic [1:0] NodeOpReset = 2'd2;

  // Hub event lanes, in queue order within a cycle
  typedef enum int unsigned {
    LANE_VOTE_OUT,
    LANE_ACC_PARITY,
    LANE_DOWN0,
    LANE_DOWN1
  } lane_e;

  localparam int unsigned NumLanes = int'(LANE_DOWN1) + 1;
  localparam int unsigned QueueDepth = 8;

  typedef struct packed {
    evt_code_e code;
    logic [SeqWidth32-1:0] info;
  } event_rec_t;

  typedef logic [IndexWidth-1:0] index_t;

  // Build one ring entry
  function automatic logic [EntryBits-1:0] ring_entry(
      input ring_kind_e kind, input logic [15:0] code, input logic [SeqWidth32-1:0] info,
      input logic [NodeWidth-1:0] node, input index_t index);
    logic [EntryBits-1:0] entry;
    entry = '0;
    entry[0+:SeqWidth32] = info;
    entry[8*KindByte+:8] = kind;
    entry[8*CodeByte+:16] = code;
    entry[8*NodeByte+:NodeWidth] = node;
    entry[8*IndexByte+:IndexWidth] = index;
    return entry;
  endfunction

  // ---------------------------------------------------------------------------
  // Ring indices
  // ---------------------------------------------------------------------------

  index_t alloc_q;  // entries placed in the output register
  index_t prod_q;  // entries handed to the replicator
  index_t cons_q;
  // Entries whose own B each slice has. A consumer index past them, which software can write for
  // a slice that has left, raises no interrupt.
  index_t [NumSlices-1:0] comp_q;
  logic [NumSlices-1:0] fresh_q;
  logic [NumSlices-1:0] fresh_d;
  index_t used;
  logic room;
  logic last_free;
  logic free_any;
  logic [MemAddrWidth-1:0] entry_addr;

  assign used = alloc_q - cons_q;
  assign room = used < regs.ring_mask;
  assign last_free = used == regs.ring_mask;
  assign free_any = room || last_free;
  assign entry_addr = regs.ring_base + MemAddrWidth'({alloc_q & regs.ring_mask, EntryLsb'(0)});

  // ---------------------------------------------------------------------------
  // Rendezvous proposals, one set per slice
  // ---------------------------------------------------------------------------

  logic [NumSlices-1:0][ProposalWords-1:0][PioDataWidth-1:0] proposal_q;
  logic [NumSlices-1:0][ProposalWords-1:0] proposal_par_q;
  logic [PioDataWidth-1:0] strobe_mask;

  always_comb begin
    for (int unsigned lane = 0; lane < PioStrbWidth; lane++) begin
      strobe_mask[8*lane+:8] = {8{regs.proposal_strb[lane]}};
    end
  end

  for (genvar s = 0; s < NumSlices; s++) begin : g_proposal
    logic [PioDataWidth-1:0] merged;

    assign merged = (proposal_q[s][regs.proposal_word] & ~strobe_mask) |
        (regs.proposal_wdata[s] & strobe_mask);

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        proposal_q[s] <= '0;
        proposal_par_q[s] <= '0;
      end else if (regs.proposal_we) begin
        proposal_q[s][regs.proposal_word] <= merged;
        proposal_par_q[s][regs.proposal_word] <= ^merged;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reflection sequencer
  // ---------------------------------------------------------------------------

  logic round_q;
  logic block_active_q;
  logic [BeatWidth-1:0] beat_q;
  logic [NumSlices-1:0] block_live_q;
  logic [SeqWidth32-1:0] block_seq_q;
  logic block_start;
  logic block_last;
  logic take_block;
  logic [EntryBits-1:0] block_data;
  logic [1:0] beat_slice;
  logic beat_half;

  // Start a round once its final word is in, then send the eight beats back to back
  assign block_start = round_q && !block_active_q;
  assign beat_slice  = beat_q[BeatWidth-1:1];
  assign beat_half   = beat_q[0];

  always_comb begin
    block_data = '0;
    if (beat_q < BeatWidth'(ProposalBeats)) begin
      for (int unsigned s = 0; s < NumSlices; s++) begin
        if (beat_slice == 2'(s) && block_live_q[s]) begin
          block_data = {proposal_q[s][2*beat_half+1], proposal_q[s][2*beat_half]};
        end
      end
    end else if (beat_q == BeatWidth'(ProposalBeats)) begin
      block_data[TrailerSeqLsb+:SeqWidth32] = block_seq_q;
      block_data[TrailerLiveLsb+:NumSlices] = block_live_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Hub events
  // ---------------------------------------------------------------------------

  logic [NumNodes-1:0] down_q;
  logic [NumNodes-1:0] down_d;
  logic seen_down0;
  logic seen_down1;
  logic seen_reset;
  logic new_down0;
  logic new_down1;
  logic [NumLanes-1:0] lane_push;
  event_rec_t [NumLanes-1:0] lane_data;
  logic [NumLanes-1:0] lane_dropped;
  logic queue_valid;
  logic queue_pop;
  event_rec_t queue_head;
  logic queue_parity_err;

  assign seen_down0 = node_upd0.valid && node_upd0.ready && (2'(node_upd0.op) == NodeOpDown);
  assign seen_down1 = node_upd1.valid && node_upd1.ready && (2'(node_upd1.op) == NodeOpDown);
  assign seen_reset = node_upd_sw.valid && node_upd_sw.ready && (2'(node_upd_sw.op) == NodeOpReset);

  // Queue one entry per destination going down, however many packets fail with it. A reset of
  // the destination in the same cycle counts as earlier, so the down is reported.
  assign new_down0 = seen_down0 &&
      (!down_q[node_upd0.node] || (seen_reset && (node_upd_sw.node == node_upd0.node)));
  assign new_down1 = seen_down1 &&
      (!down_q[node_upd1.node] || (seen_reset && (node_upd_sw.node == node_upd1.node))) &&
      !(new_down0 && (node_upd0.node == node_upd1.node));

  always_comb begin
    down_d = down_q;
    if (seen_reset) begin
      down_d[node_upd_sw.node] = 1'b0;
    end
    if (seen_down0) begin
      down_d[node_upd0.node] = 1'b1;
    end
    if (seen_down1) begin
      down_d[node_upd1.node] = 1'b1;
    end
  end

  always_comb begin
    lane_push = '0;
    lane_data = '0;
    lane_push[LANE_VOTE_OUT] = member_evt_i.valid && (member_evt_i.code == EVT_VOTE_OUT);
    lane_data[LANE_VOTE_OUT].code = EVT_VOTE_OUT;
    lane_data[LANE_VOTE_OUT].info = SeqWidth32'(member_evt_i.info & 24'(VoteInfoMask));
    lane_push[LANE_ACC_PARITY] = accept_evt_i.valid && (accept_evt_i.code == EVT_ACC_PARITY);
    lane_data[LANE_ACC_PARITY].code = EVT_ACC_PARITY;
    lane_data[LANE_ACC_PARITY].info = SeqWidth32'(accept_evt_i.info[WindowInfoWidth-1:0]);
    lane_push[LANE_DOWN0] = new_down0;
    lane_data[LANE_DOWN0].code = EVT_DEST_DOWN;
    lane_data[LANE_DOWN0].info = SeqWidth32'(node_upd0.node);
    lane_push[LANE_DOWN1] = new_down1;
    lane_data[LANE_DOWN1].code = EVT_DEST_DOWN;
    lane_data[LANE_DOWN1].info = SeqWidth32'(node_upd1.node);
  end

  // The event queue's fill is not needed
  /* verilator lint_off PINCONNECTEMPTY */
  qtm_rdv_evq #(
      .Width ($bits(event_rec_t)),
      .Depth (QueueDepth),
      .Writes(NumLanes)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (lane_push),
      .data_i      (lane_data),
      .dropped_o   (lane_dropped),
      .valid_o     (queue_valid),
      .count_o     (),
      .pop_i       (queue_pop),
      .data_o      (queue_head),
      .parity_err_o(queue_parity_err)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Hold read values and acceptance's ops in one short queue, in the order they were taken. A
  // read value goes ahead of an acceptance op of the same cycle. Acceptance drops a packet for
  // any cycle in which its op is refused, and the sender then waits a whole ACK timeout.
  // ---------------------------------------------------------------------------

  localparam int unsigned InputDepth = 4;
  localparam int unsigned InputCountWidth = $clog2(InputDepth + 1);
  localparam int unsigned InputUrgent = InputDepth - 1;

  typedef enum int unsigned {
    INPUT_VOTER,
    INPUT_ACCEPT
  } input_e;

  localparam int unsigned NumInputs = int'(INPUT_ACCEPT) + 1;

  // The code covers the value, its error flag and the length, the fields that vary
  /* verilator lint_off UNUSEDSIGNAL */
  inb_op_t voter_op;
  /* verilator lint_on UNUSEDSIGNAL */
  logic voter_valid;
  logic [NumInputs-1:0] input_push;
  inb_op_t [NumInputs-1:0] input_data;
  logic take_accept;
  logic held_valid;
  inb_op_t held_op;
  logic [InputCountWidth-1:0] held_count;
  logic input_parity_err;
  logic urgent;

  // Check the voter's read value before it enters the order, and hold it on a bad code
  assign voter_op = from_voter.op;

  qtm_code_check #(
      .Width($bits(voter_op.data) + 1 + LenWidth)
  ) u_voter_check (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .phase_i  (phase_i),
      .phase_n_i(phase_n_i),
      .valid_i  (from_voter.valid),
      .valid_b_i(voter_valid_b_i),
      .data_i   ({voter_op.data, voter_op.err, voter_op.len}),
      .parity_i (voter_parity_i),
      .valid_o  (voter_valid),
      .rail_o   (voter_rail_o)
  );

  assign from_voter.ready = rst_ni && voter_valid && (held_count < InputCountWidth'(InputDepth));
  assign from_accept.ready = rst_ni &&
      ((held_count + InputCountWidth'(voter_valid)) < InputCountWidth'(InputDepth));

  // Count the held ops again for the voter's second ready line, so that a
  // fault in one count or on one line shows as two different readies
  logic [InputCountWidth-1:0] held_count_b_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_count_b_q <= '0;
    end else begin
      held_count_b_q <= held_count_b_q + InputCountWidth'(input_push[INPUT_VOTER]) +
          InputCountWidth'(input_push[INPUT_ACCEPT]) - InputCountWidth'(take_accept);
    end
  end

  // Hold the second line with the checked valid as the first is held
  assign voter_ready_b_o = rst_ni && voter_valid && (held_count_b_q < InputCountWidth'(InputDepth));

  always_comb begin
    input_push = '0;
    input_push[INPUT_VOTER] = voter_valid && from_voter.ready;
    input_push[INPUT_ACCEPT] = from_accept.valid && from_accept.ready;
    input_data = '0;
    input_data[INPUT_VOTER] = from_voter.op;
    input_data[INPUT_ACCEPT] = from_accept.op;
  end

  // Readiness keeps every push within the free places, so nothing is dropped here
  /* verilator lint_off PINCONNECTEMPTY */
  qtm_rdv_evq #(
      .Width ($bits(inb_op_t)),
      .Depth (InputDepth),
      .Writes(NumInputs)
  ) u_input (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_i      (input_push),
      .data_i      (input_data),
      .dropped_o   (),
      .valid_o     (held_valid),
      .count_o     (held_count),
      .pop_i       (take_accept),
      .data_o      (held_op),
      .parity_err_o(input_parity_err)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Give held ops the output ahead of inserted entries once the queue is nearly full
  assign urgent = held_valid && (held_count >= InputCountWidth'(InputUrgent));

  // ---------------------------------------------------------------------------
  // Choose the next op: reflection beats, then a lost-event overflow entry, then the
  // rendezvous-done entry, then queued events, then held ops. A nearly full input queue goes
  // first, but only for WaitBound ops while an inserted entry waits.
  // ---------------------------------------------------------------------------

  localparam int unsigned WaitBound = InputUrgent;
  localparam int unsigned WaitWidth = $clog2(WaitBound + 1);

  logic out_valid_q;
  logic out_ring_q;
  inb_op_t out_op_q;
  logic load;
  logic insert_waiting;
  logic overdue;
  logic hold_inserts;
  logic take_lost;
  logic take_done;
  logic take_event;
  logic take_insert;
  logic accept_irq;
  logic accept_emit;
  logic accept_overflow;
  logic lost_q;
  logic done_q;
  logic [SeqWidth32-1:0] done_seq_q;
  logic [WaitWidth-1:0] wait_q;
  logic next_valid;
  logic next_ring;
  inb_op_t next_op;

  assign load = !out_valid_q || to_repl.ready;
  assign insert_waiting = block_active_q || (lost_q && free_any) || ((done_q || queue_valid) && room);
  assign overdue = wait_q == WaitWidth'(WaitBound);
  assign hold_inserts = urgent && !overdue;

  assign take_block = load && !hold_inserts && block_active_q;
  assign take_lost = load && !hold_inserts && !block_active_q && lost_q && free_any;
  assign take_done = load && !hold_inserts && !block_active_q && !take_lost && done_q && room;
  assign take_event = load && !hold_inserts && !block_active_q && !take_lost && !done_q &&
      queue_valid && room;
  assign take_insert = take_block || take_lost || take_done || take_event;
  assign take_accept = load && held_valid && !take_insert;
  assign queue_pop = take_event;
  assign block_last = beat_q == BeatWidth'(BlockBeats - 1);

  // A full ring drops the interrupt, and its last entry takes an overflow entry if it is free
  assign accept_irq = held_op.kind == INB_IRQ;
  assign accept_overflow = accept_irq && !room;
  assign accept_emit = !accept_irq || free_any;

  always_comb begin
    next_valid = 1'b0;
    next_ring = 1'b0;
    next_op = held_op;
    if (take_block) begin
      next_valid = 1'b1;
      next_op = '0;
      next_op.kind = INB_REFLECT;
      next_op.addr = regs.block_base | MemAddrWidth'({beat_q, EntryLsb'(0)});
      next_op.len = LenWidth'(RingEntryBytes);
      next_op.data = block_data;
    end else if (take_lost) begin
      next_valid = 1'b1;
      next_ring = 1'b1;
      next_op = '0;
      next_op.kind = INB_EVENT;
      next_op.addr = entry_addr;
      next_op.len = LenWidth'(RingEntryBytes);
      next_op.data = ring_entry(RING_OVERFLOW, '0, '0, cfg_i.node_id, alloc_q);
    end else if (take_done) begin
      next_valid = 1'b1;
      next_ring = 1'b1;
      next_op = '0;
      next_op.kind = INB_EVENT;
      next_op.addr = entry_addr;
      next_op.len = LenWidth'(RingEntryBytes);
      next_op.data = ring_entry(RING_RDV_DONE, '0, done_seq_q, cfg_i.node_id, alloc_q);
    end else if (take_event) begin
      next_valid = 1'b1;
      next_ring = 1'b1;
      next_op = '0;
      next_op.kind = INB_EVENT;
      next_op.addr = entry_addr;
      next_op.len = LenWidth'(RingEntryBytes);
      next_op.data =
          ring_entry(RING_HUB_EVENT, 16'(queue_head.code), queue_head.info, cfg_i.node_id, alloc_q);
    end else if (take_accept && accept_irq) begin
      next_valid = accept_emit;
      next_ring = accept_emit;
      next_op.addr = entry_addr;
      next_op.len = LenWidth'(RingEntryBytes);
      next_op.has_slot = 1'b0;
      if (accept_overflow) begin
        next_op.data = ring_entry(RING_OVERFLOW, '0, '0, cfg_i.node_id, alloc_q);
      end else begin
        next_op.data[8*IndexByte+:IndexWidth] = alloc_q;
      end
    end else if (take_accept) begin
      next_valid = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_ring_q  <= 1'b0;
    end else if (load) begin
      out_valid_q <= next_valid;
      out_ring_q  <= next_ring;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load && next_valid) begin
      out_op_q <= next_op;
    end
  end

  assign to_repl.valid = out_valid_q;
  assign to_repl.op = out_op_q;

  // ---------------------------------------------------------------------------
  // Control state, with one parity bit over all of it
  // ---------------------------------------------------------------------------

  index_t alloc_d;
  index_t prod_d;
  index_t cons_d;
  index_t [NumSlices-1:0] comp_d;
  logic round_d;
  logic block_active_d;
  logic [BeatWidth-1:0] beat_d;
  logic [NumSlices-1:0] block_live_d;
  logic [SeqWidth32-1:0] block_seq_d;
  logic lost_d;
  logic done_d;
  logic [SeqWidth32-1:0] done_seq_d;
  logic [WaitWidth-1:0] wait_d;
  logic [NumSlices-1:0] irq_d;
  logic [NumSlices-1:0] irq_q;
  logic state_parity_q;

  always_comb begin
    alloc_d = alloc_q + IndexWidth'(load && next_ring);
    prod_d  = prod_q + IndexWidth'(out_valid_q && to_repl.ready && out_ring_q);
    cons_d  = regs.consumer_we ? regs.consumer_wdata : cons_q;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      // A joining slice gets the entries from its writer's start on, and the earlier ones from
      // the memory copy. It counts those as completed but raises irq_o only after its own.
      comp_d[s] = join_start_i[s] ? prod_q - join_ring_skip_i : comp_q[s] + IndexWidth'(ring.done[s]);
      fresh_d[s] = join_start_i[s] || (fresh_q[s] && !ring.done[s]);
      irq_d[s]   = (member.live[s] || member.joining[s]) && !fresh_q[s] && (comp_q[s] != cons_q) &&
          ((comp_q[s] - cons_q) <= (prod_q - cons_q));
    end

    // Round and block
    round_d = round_q;
    block_active_d = block_active_q;
    beat_d = beat_q;
    block_live_d = block_live_q;
    block_seq_d = block_seq_q;
    if (block_start) begin
      round_d = 1'b0;
      block_active_d = 1'b1;
      beat_d = '0;
      block_live_d = member.live;
      block_seq_d = block_seq_q + 1'b1;
    end else if (take_block) begin
      beat_d = beat_q + 1'b1;
      block_active_d = !block_last;
    end
    if (regs.proposal_we && (regs.proposal_word == 2'(FinalWord))) begin
      round_d = 1'b1;
    end

    // A hub event lost to a full queue leaves an overflow entry
    lost_d = lost_q;
    if (take_lost) begin
      lost_d = 1'b0;
    end
    if (lane_dropped != '0) begin
      lost_d = 1'b1;
    end

    // Keep one place for the rendezvous-done entry. A later round that completes before it is
    // placed takes the place with its own sequence number, which covers the earlier round too.
    done_d = done_q;
    done_seq_d = done_seq_q;
    if (take_done) begin
      done_d = 1'b0;
    end
    if (take_block && block_last) begin
      done_d = 1'b1;
      done_seq_d = block_seq_q;
    end

    // Count held ops passed ahead of a waiting insert
    wait_d = wait_q;
    if (take_insert) begin
      wait_d = '0;
    end else if (take_accept && insert_waiting) begin
      wait_d = wait_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      alloc_q        <= '0;
      prod_q         <= '0;
      cons_q         <= '0;
      comp_q         <= '0;
      fresh_q        <= '0;
      round_q        <= 1'b0;
      block_active_q <= 1'b0;
      beat_q         <= '0;
      block_live_q   <= '0;
      block_seq_q    <= '0;
      lost_q         <= 1'b0;
      done_q         <= 1'b0;
      done_seq_q     <= '0;
      wait_q         <= '0;
      down_q         <= '0;
      irq_q          <= '0;
      state_parity_q <= 1'b0;
    end else begin
      alloc_q <= alloc_d;
      prod_q <= prod_d;
      cons_q <= cons_d;
      comp_q <= comp_d;
      fresh_q <= fresh_d;
      round_q <= round_d;
      block_active_q <= block_active_d;
      beat_q <= beat_d;
      block_live_q <= block_live_d;
      block_seq_q <= block_seq_d;
      lost_q <= lost_d;
      done_q <= done_d;
      done_seq_q <= done_seq_d;
      wait_q <= wait_d;
      down_q <= down_d;
      irq_q <= irq_d;
      state_parity_q <= ^{
        alloc_d,
        prod_d,
        cons_d,
        comp_d,
        fresh_d,
        round_d,
        block_active_d,
        beat_d,
        block_live_d,
        block_seq_d,
        lost_d,
        done_d,
        done_seq_d,
        wait_d,
        down_d
      };
    end
  end

  assign irq_o = rst_ni ? irq_q : '0;
  assign regs.producer = prod_q;
  assign regs.consumer = cons_q;
  assign regs.round_busy = round_q || block_active_q;

  // ---------------------------------------------------------------------------
  // Checks and events
  // ---------------------------------------------------------------------------

  logic state_err;
  logic proposal_err;
  logic fault_q;
  logic fault_reported_q;
  logic [ReportWidth-1:0] reports_q;
  logic [ReportWidth:0] reports_sum;
  logic [$clog2(NumLanes+2)-1:0] drops;
  evt_t evt_q;

  assign state_err = state_parity_q != ^{
    alloc_q,
    prod_q,
    cons_q,
    comp_q,
    fresh_q,
    round_q,
    block_active_q,
    beat_q,
    block_live_q,
    block_seq_q,
    lost_q,
    done_q,
    done_seq_q,
    wait_q,
    down_q
  };

  always_comb begin
    proposal_err = 1'b0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      for (int unsigned w = 0; w < ProposalWords; w++) begin
        proposal_err |= (^proposal_q[s][w]) != proposal_par_q[s][w];
      end
    end
  end

  // Count every dropped entry, and report them one a cycle
  always_comb begin
    drops = $bits(drops)'(take_accept && accept_overflow);
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      drops = drops + $bits(drops)'(lane_dropped[lane]);
    end
    reports_sum = (ReportWidth + 1)'(reports_q) + (ReportWidth + 1)'(drops);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fault_q <= 1'b0;
      fault_reported_q <= 1'b0;
      reports_q <= '0;
      evt_q <= '0;
    end else begin
      fault_q <= fault_q || state_err || proposal_err || queue_parity_err || input_parity_err;
      evt_q   <= '0;
      if (fault_q && !fault_reported_q) begin
        fault_reported_q <= 1'b1;
        evt_q.valid <= 1'b1;
        evt_q.code <= EVT_PARITY_FATAL;
        evt_q.info <= 24'({input_parity_err, queue_parity_err, proposal_err, state_err});
        reports_q <= reports_sum[ReportWidth] ? '1 : reports_sum[ReportWidth-1:0];
      end else if (reports_sum != '0) begin
        evt_q.valid <= 1'b1;
        evt_q.code  <= EVT_RING_OVERFLOW;
        evt_q.info  <= 24'(alloc_q);
        reports_q   <= reports_sum[ReportWidth] ? '1 : reports_sum[ReportWidth-1:0] - 1'b1;
      end
    end
  end

  assign evt.evt = evt_q;
  assign check.fatal = fault_q;
  assign check.rails = '{default: 2'b01};

  // Destination rebinds, syncs and the port fields do not make hub events
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_inputs;
  assign unused_inputs = ^{node_upd0.port, node_upd1.port, node_upd_sw.port, member.probation};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
