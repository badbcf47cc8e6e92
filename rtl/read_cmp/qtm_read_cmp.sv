// Remote read comparator

module qtm_read_cmp
  import qtm_pkg::*;
  import qtm_read_cmp_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  cfg_t                              cfg_i,
    input  logic                              halt_i,
           qtm_rd_open_if.dst                 open,
           qtm_fetch_if.dst                   fetch0,
           qtm_fetch_if.dst                   fetch1,
           qtm_fetch_if.dst                   fetch2,
           qtm_memr_if.mgr                    memr0,
           qtm_memr_if.mgr                    memr1,
           qtm_memr_if.mgr                    memr2,
           qtm_buf_if.client                  buf0,
           qtm_buf_if.client                  buf1,
           qtm_buf_if.client                  buf2,
           qtm_slot_if.client                 slot,
    output logic                              lend_o,
    output logic              [SlotWidth-1:0] lend_slot_o,
    input  logic                              lend_back_i,
           qtm_inb_op_if.src                  refetch,
           qtm_tx_req_if.src                  rsp,
           qtm_replay_if.cmp                  replay,
           qtm_member_if.view                 member,
           qtm_voteout_if.src                 voteout,
           qtm_evt_if.src                     evt,
           qtm_check_if.src                   check
);

  localparam int unsigned Latency = BufReadLatency;
  localparam logic [1:0] RailGood = 2'b01;
  localparam int unsigned CompareRails = NumSlices;

  typedef struct packed {
    logic open;
    logic decided;
    logic replay;
    logic retried;
    logic [SliceWidth-1:0] avoid;
    logic ref_valid;
    logic [SliceWidth-1:0] ref_slice;
    logic [WordCountWidth-1:0] stored;
    logic [WordCountWidth-1:0] words;
    logic [NumSlices-1:0] done;
    logic [NumSlices-1:0] ok;
    logic [NumSlices-1:0] fetchers;
  } slot_state_t;

  // Membership as this unit sees it
  logic [NumSlices-1:0] gone_q;
  logic [NumSlices-1:0] live;
  logic several_live;
  logic [NumSlices-1:0] verdict_live;
  logic [(1<<SliceWidth)-1:0] live_slots;

  // Slice fetch and intake
  logic [NumSlices-1:0] claim;
  logic [NumSlices-1:0][SlotWidth-1:0] claim_slot;
  logic [NumSlices-1:0] r_error;
  logic [NumSlices-1:0] word_valid;
  logic [NumSlices-1:0] word_ready;
  word_t [NumSlices-1:0] word;
  logic [NumSlices-1:0] fetch_fatal;

  // Buffer ports
  logic [NumSlices-1:0] buf_valid;
  logic [NumSlices-1:0] buf_ready;
  logic [NumSlices-1:0] buf_write;
  logic [NumSlices-1:0][BufAddrWidth-1:0] buf_addr;
  logic [NumSlices-1:0] buf_rsp_valid;
  logic [NumSlices-1:0][MemDataWidth-1:0] buf_rsp_data;

  // Issue stage
  slot_state_t [NumSlices-1:0] head_state;
  logic [NumSlices-1:0] failed;
  logic [NumSlices-1:0] reads_pending;
  logic [NumSlices-1:0] ref_gone;
  logic [NumSlices-1:0] want_drop;
  logic [NumSlices-1:0] want_read;
  logic [NumSlices-1:0] want_write;
  logic [NumSlices-1:0] want_promote;
  logic [NumSlices-1:0] promote;
  logic [NumSlices-1:0] buf_fire;
  logic [NumSlices-1:0] wait_q;
  logic [NumSlices-1:0] wait_write_q;
  logic [NumSlices-1:0] wait_promote_q;
  logic [NumSlices-1:0] held;
  logic [NumSlices-1:0] held_gone;
  logic [NumSlots-1:0] gone_writes;
  step_t [NumSlices-1:0] issued;

  // Buffer wait and compare stage
  step_t [NumSlices-1:0][Latency-1:0] pipe_q;
  logic [NumSlices-1:0][Latency-1:0][MemDataWidth-1:0] copy_q;
  logic [NumSlices-1:0][MemDataWidth-1:0] compare_copy;
  step_t [NumSlices-1:0] compare_q;
  logic [NumSlices-1:0] match_a;
  logic [NumSlices-1:0] match_b;
  logic [NumSlices-1:0] match_a_q;
  logic [NumSlices-1:0] match_b_q;
  logic [NumSlices-1:0] compare_read;
  logic [NumSlices-1:0] miss_q;
  logic [NumSlices-1:0][SlotWidth-1:0] miss_slot_q;
  logic [NumSlices-1:0] miss_next;
  logic [NumSlices-1:0] report;
  logic [NumSlices-1:0] report_ok;
  logic [NumSlices-1:0] rsp_missing;

  // Slot state
  slot_state_t [NumSlots-1:0] state_q;
  slot_state_t [NumSlots-1:0] state_d;
  logic [NumSlots-1:0] state_parity_q;
  logic [NumSlots-1:0] state_bad;
  logic [NumSlots-1:0] open_mask;
  logic [NumSlots-1:0] decided_mask;
  logic [NumSlots-1:0] holding;

  // Verdict
  logic [NumSlots-1:0] complete;
  logic [SlotWidth-1:0] verdict_slot;
  slot_state_t verdict_state;
  logic go;
  decision_t decision_a;
  decision_t decision_b;
  logic halted_q;
  logic [NumSlots-1:0] refetch_request;

  // Replays
  logic replay_take;
  desc_t replay_desc;
  desc_t open_desc;
  logic done_valid_q;
  logic done_port_q;
  logic [TxEntryWidth-1:0] done_entry_q;
  logic done_err_q;
  logic [SlotWidth-1:0] done_slot_q;
  logic free_valid_q;
  logic [SlotWidth-1:0] free_slot_q;

  // Descriptor reads: release, repeated fetch, verdict
  logic [2:0] desc_read;
  logic [1:0] desc_check;
  logic [2:0][SlotWidth-1:0] desc_read_slot;
  desc_t [2:0] desc_read_data;
  logic desc_parity_err;
  logic release_sent;
  logic [SlotWidth-1:0] release_slot;
  logic release_fatal;
  logic refetch_fatal;

  // Outputs
  logic [NumSlices-1:0] voteout_q;
  logic voteout_halt_q;
  evt_t evt_d;
  evt_t evt_q;
  logic fatal_d;
  logic fatal_q;
  logic [CompareRails-1:0][1:0] compare_pairs_d;
  logic [CompareRails-1:0][1:0] compare_pairs_q;
  decision_t decision_a_q;
  decision_t decision_b_q;
  logic [DecisionWidth-1:0][1:0] decision_pairs;
  logic [1:0] compare_z;
  logic [1:0] decision_z;
  logic [ReadCmpRails-1:0][1:0] rails;

  // ---------------------------------------------------------------------------
  // Membership
  // ---------------------------------------------------------------------------

  // Stop counting a slice from the cycle its vote-out or R error is known
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      gone_q <= '0;
    end else begin
      gone_q <= (gone_q | decision_a.voteout | r_error) & member.live;
    end
  end

  assign live = member.live & ~gone_q;
  assign several_live = !$onehot0(live);
  assign live_slots = {{((1 << SliceWidth) - NumSlices) {1'b0}}, live};

  // ---------------------------------------------------------------------------
  // Slices
  // ---------------------------------------------------------------------------

  qtm_read_cmp_fetch u_fetch0 (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .halt_i      (halt_i),
      .live_i      (live[0] || wait_q[0]),
      .fetch       (fetch0),
      .memr        (memr0),
      .claim_o     (claim[0]),
      .claim_slot_o(claim_slot[0]),
      .r_error_o   (r_error[0]),
      .word_valid_o(word_valid[0]),
      .word_ready_i(word_ready[0]),
      .word_o      (word[0]),
      .fatal_o     (fetch_fatal[0])
  );

  qtm_read_cmp_fetch u_fetch1 (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .halt_i      (halt_i),
      .live_i      (live[1] || wait_q[1]),
      .fetch       (fetch1),
      .memr        (memr1),
      .claim_o     (claim[1]),
      .claim_slot_o(claim_slot[1]),
      .r_error_o   (r_error[1]),
      .word_valid_o(word_valid[1]),
      .word_ready_i(word_ready[1]),
      .word_o      (word[1]),
      .fatal_o     (fetch_fatal[1])
  );

  qtm_read_cmp_fetch u_fetch2 (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .halt_i      (halt_i),
      .live_i      (live[2] || wait_q[2]),
      .fetch       (fetch2),
      .memr        (memr2),
      .claim_o     (claim[2]),
      .claim_slot_o(claim_slot[2]),
      .r_error_o   (r_error[2]),
      .word_valid_o(word_valid[2]),
      .word_ready_i(word_ready[2]),
      .word_o      (word[2]),
      .fatal_o     (fetch_fatal[2])
  );

  // Connect the buffer ports
  assign buf0.req_valid = buf_valid[0];
  assign buf1.req_valid = buf_valid[1];
  assign buf2.req_valid = buf_valid[2];
  assign buf0.req_write = buf_write[0];
  assign buf1.req_write = buf_write[1];
  assign buf2.req_write = buf_write[2];
  assign buf0.req_addr = buf_addr[0];
  assign buf1.req_addr = buf_addr[1];
  assign buf2.req_addr = buf_addr[2];
  assign buf0.req_wdata = word[0].data;
  assign buf1.req_wdata = word[1].data;
  assign buf2.req_wdata = word[2].data;
  assign buf0.req_wpar = word[0].par;
  assign buf1.req_wpar = word[1].par;
  assign buf2.req_wpar = word[2].par;
  assign buf_ready = {buf2.req_ready, buf1.req_ready, buf0.req_ready};
  assign buf_rsp_valid = {buf2.rsp_valid, buf1.rsp_valid, buf0.rsp_valid};
  assign buf_rsp_data = {buf2.rsp_rdata, buf1.rsp_rdata, buf0.rsp_rdata};

  // ---------------------------------------------------------------------------
  // Issue: write as reference, read to compare, or drop
  // ---------------------------------------------------------------------------

  // A waiting takeover keeps the slot, otherwise the lowest slice wins. A write of a slice that
  // has left is still waiting for its bank holds every takeover of its slot, so that it cannot
  // land on the new reference's word.
  always_comb begin
    promote = want_promote;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      for (int unsigned t = 0; t < NumSlices; t++) begin
        if ((t != s) && want_promote[t] && (word[t].slot == word[s].slot) &&
            ((held[t] && wait_promote_q[t]) || ((t < s) && !(held[s] && wait_promote_q[s]))))
        begin
          promote[s] = 1'b0;
        end
        if ((t != s) && held_gone[t] && wait_write_q[t] && (word[t].slot == word[s].slot) &&
            !held[s]) begin
          promote[s] = 1'b0;
        end
      end
    end
  end

  // Slots with a write of a departed slice still waiting for its bank
  always_comb begin
    gone_writes = '0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (held_gone[s] && wait_write_q[s]) begin
        gone_writes[word[s].slot] = 1'b1;
      end
    end
  end

  for (genvar s = 0; s < NumSlices; s++) begin : g_issue
    logic [WordCountWidth-1:0] position;

    assign head_state[s] = state_q[word[s].slot];
    assign position = WordCountWidth'(word[s].word);
    assign failed[s] = miss_q[s] && (miss_slot_q[s] == word[s].slot);
    assign ref_gone[s] = !head_state[s].ref_valid || !live_slots[head_state[s].ref_slice];

    always_comb begin
      reads_pending[s] = (compare_q[s].step == STEP_READ);
      for (int unsigned i = 0; i < Latency; i++) begin
        reads_pending[s] = reads_pending[s] || (pipe_q[s][i].step == STEP_READ);
      end
    end

    // Keep a request that waits for its grant as it was, even if its slot has failed or its
    // slice has left since. The buffer requires a request to hold until granted, and a late miss
    // only turns a read into one more failed compare. A departed slice's word is kept in its
    // fetch queue until the grant, and its result is dropped.
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        wait_q[s] <= 1'b0;
        wait_write_q[s] <= 1'b0;
        wait_promote_q[s] <= 1'b0;
      end else begin
        wait_q[s] <= buf_valid[s] && !buf_ready[s];
        wait_write_q[s] <= buf_write[s];
        wait_promote_q[s] <= promote[s];
      end
    end

    assign held[s] = wait_q[s];
    assign held_gone[s] = wait_q[s] && !live[s];

    // Compare stored words, and hold a slice that is ahead of its reference
    assign want_drop[s] = word_valid[s] && (!live[s] || failed[s]) && !held[s];
    assign want_read[s] = held[s] ? !wait_write_q[s] : word_valid[s] && live[s] && !failed[s] &&
        (position < head_state[s].stored);
    assign want_write[s] = held[s] ? wait_write_q[s] && !wait_promote_q[s] : word_valid[s] &&
        live[s] && !failed[s] && (position == head_state[s].stored) &&
        head_state[s].ref_valid && (head_state[s].ref_slice == SliceWidth'(s));

    // A clean slice that has caught up takes over from a reference that left
    assign want_promote[s] = held[s] ? wait_promote_q[s] : word_valid[s] && live[s] &&
        !failed[s] && (position == head_state[s].stored) && ref_gone[s] && !reads_pending[s] &&
        !(head_state[s].retried && (head_state[s].avoid == SliceWidth'(s)) && several_live);

    assign buf_valid[s] = want_read[s] || want_write[s] || promote[s];
    assign buf_write[s] = want_write[s] || promote[s];
    assign buf_addr[s] = {word[s].slot, word[s].word};
    assign buf_fire[s] = buf_valid[s] && buf_ready[s];
    assign word_ready[s] = want_drop[s] || buf_fire[s];

    always_comb begin
      issued[s] = '0;
      issued[s].slot = word[s].slot;
      issued[s].last = word[s].last;
      if (buf_fire[s]) begin
        issued[s].step = buf_write[s] ? STEP_WRITE : STEP_READ;
      end else if (want_drop[s] && live[s]) begin
        issued[s].step = STEP_DROP;
      end
    end

    // Wait for the stored word
    always_ff @(posedge clk_i) begin
      if (!rst_ni || !live[s]) begin
        pipe_q[s] <= '0;
        compare_q[s] <= '0;
      end else begin
        pipe_q[s][0] <= issued[s];
        for (int unsigned i = 1; i < Latency; i++) begin
          pipe_q[s][i] <= pipe_q[s][i-1];
        end
        compare_q[s] <= pipe_q[s][Latency-1];
      end
    end

    // Carry the copy without reset, only a read step uses it
    always_ff @(posedge clk_i) begin
      copy_q[s][0] <= word[s].data;
      for (int unsigned i = 1; i < Latency; i++) begin
        copy_q[s][i] <= copy_q[s][i-1];
      end
    end

    assign rsp_missing[s] = (pipe_q[s][Latency-1].step == STEP_READ) && !buf_rsp_valid[s];
    assign compare_copy[s] = copy_q[s][Latency-1];
    assign compare_read[s] = (compare_q[s].step == STEP_READ);

    // Collect the slice's result for its slot
    assign miss_next[s] = miss_q[s] || (compare_read[s] && !match_a_q[s]) ||
        (compare_q[s].step == STEP_DROP);
    assign report[s] = live[s] && (compare_q[s].step != STEP_NONE) && compare_q[s].last;
    assign report_ok[s] = !miss_next[s];

    always_ff @(posedge clk_i) begin
      if (!rst_ni || !live[s]) begin
        miss_q[s] <= 1'b0;
        miss_slot_q[s] <= '0;
      end else if (compare_q[s].step != STEP_NONE) begin
        miss_q[s] <= miss_next[s] && !compare_q[s].last;
        miss_slot_q[s] <= compare_q[s].slot;
      end
    end
  end

  // Compare twice as the stored word arrives, and keep only the results
  qtm_read_cmp_compare u_compare_a (
      .copy_i  (compare_copy),
      .stored_i(buf_rsp_data),
      .match_o (match_a)
  );

  qtm_read_cmp_compare u_compare_b (
      .copy_i  (compare_copy),
      .stored_i(buf_rsp_data),
      .match_o (match_b)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      match_a_q <= '0;
      match_b_q <= '0;
    end else begin
      match_a_q <= match_a;
      match_b_q <= match_b;
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      compare_pairs_d[s] = compare_read[s] ? {match_a_q[s], !match_b_q[s]} : RailGood;
    end
  end

  // ---------------------------------------------------------------------------
  // Verdict
  // ---------------------------------------------------------------------------

  // A slot is complete once every slice it was fetched from and that is still live has
  // returned all of it
  always_comb begin
    for (int unsigned x = 0; x < NumSlots; x++) begin
      complete[x] = state_q[x].open && !state_q[x].decided && !gone_writes[x] &&
          ((state_q[x].done | ~(live & state_q[x].fetchers)) == '1) &&
          ((live & state_q[x].fetchers) != '0) && !halted_q;
    end
  end

  always_comb begin
    verdict_slot = '0;
    for (int x = NumSlots - 1; x >= 0; x--) begin
      if (complete[x]) begin
        verdict_slot = SlotWidth'(x);
      end
    end
  end

  assign go = (complete != '0);
  assign verdict_state = state_q[verdict_slot];
  assign verdict_live = live & verdict_state.fetchers;

  qtm_read_cmp_verdict u_verdict_a (
      .go_i       (go),
      .replay_i   (verdict_state.replay),
      .retried_i  (verdict_state.retried),
      .live_i     (verdict_live),
      .probation_i(member.probation),
      .ref_valid_i(verdict_state.ref_valid),
      .ref_i      (verdict_state.ref_slice),
      .good_i     (verdict_state.done & verdict_state.ok),
      .decision_o (decision_a)
  );

  qtm_read_cmp_verdict u_verdict_b (
      .go_i       (go),
      .replay_i   (verdict_state.replay),
      .retried_i  (verdict_state.retried),
      .live_i     (verdict_live),
      .probation_i(member.probation),
      .ref_valid_i(verdict_state.ref_valid),
      .ref_i      (verdict_state.ref_slice),
      .good_i     (verdict_state.done & verdict_state.ok),
      .decision_o (decision_b)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      halted_q <= 1'b0;
    end else if (decision_a.halt) begin
      halted_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------

  // A replay that finds no slot for a while borrows one from a decided response that has not
  // been released. That response is fetched again into its slot once the replay has left.
  localparam int unsigned StarveLimit = 32;
  localparam int unsigned StarveWidth = $clog2(StarveLimit + 1);

  logic [StarveWidth-1:0] starve_q;
  logic [NumSlots-1:0] lendable;
  logic [SlotWidth-1:0] lend_pick;
  logic lend_take;
  logic [SlotWidth-1:0] replay_slot;
  logic lend_valid_q;
  logic [SlotWidth-1:0] lend_slot_q;
  logic [WordCountWidth-1:0] lend_words_q;
  logic [LenWidth-1:0] lend_len_q;
  logic [MemAddrWidth-1:0] lend_addr_q;
  logic lend_port_q;
  logic [TxEntryWidth-1:0] lend_entry_q;
  logic refetch_lent_q;
  desc_t refetch_desc;
  logic done_port;
  logic [TxEntryWidth-1:0] done_entry;

  always_comb begin
    for (int unsigned x = 0; x < NumSlots; x++) begin
      lendable[x] = open_mask[x] && !holding[x] &&
          !(release_sent && (release_slot == SlotWidth'(x)));
    end
    lend_pick = '0;
    for (int x = NumSlots - 1; x >= 0; x--) begin
      if (lendable[x]) begin
        lend_pick = SlotWidth'(x);
      end
    end
  end

  assign lend_take = !slot.alloc_valid && !lend_valid_q && (lendable != '0) &&
      (starve_q == StarveWidth'(StarveLimit));

  // The descriptors have one write port, so a replay waits while a read opens
  assign replay.req_ready = rst_ni && !halt_i && (slot.alloc_valid || lend_take) && !open.valid;
  assign replay_take = replay.req_valid && replay.req_ready;
  assign replay_slot = slot.alloc_valid ? slot.alloc_slot : lend_pick;

  // Ask for a slot only while a replay waits, so that none sits idle in the offer
  assign slot.alloc_ready = rst_ni && !halt_i && replay.req_valid && !open.valid;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !replay.req_valid || replay_take) begin
      starve_q <= '0;
    end else if (starve_q != StarveWidth'(StarveLimit)) begin
      starve_q <= starve_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lend_valid_q <= 1'b0;
    end else if (replay_take && !slot.alloc_valid) begin
      lend_valid_q <= 1'b1;
    end else if (lend_back_i) begin
      lend_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (replay_take && !slot.alloc_valid) begin
      lend_slot_q  <= lend_pick;
      lend_words_q <= state_q[lend_pick].words;
      lend_len_q   <= replay.req_len;
      lend_addr_q  <= replay.req_addr;
      lend_port_q  <= replay.req_port;
      lend_entry_q <= replay.req_entry;
    end
  end

  assign lend_o = lend_valid_q;
  assign lend_slot_o = lend_slot_q;

  // Read the replay's own descriptor while its slot is borrowed. The descriptor RAM holds its
  // output until the next read, and so does this flag, because the fetch can wait to go out.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      refetch_lent_q <= 1'b0;
    end else if (desc_read[1]) begin
      refetch_lent_q <= lend_valid_q && (desc_read_slot[1] == lend_slot_q);
    end
  end

  always_comb begin
    refetch_desc = desc_read_data[1];
    if (refetch_lent_q) begin
      refetch_desc.len  = lend_len_q;
      refetch_desc.addr = lend_addr_q;
    end
    done_port  = desc_read_data[2].port;
    done_entry = desc_read_data[2].entry;
    if (lend_valid_q && (verdict_slot == lend_slot_q)) begin
      done_port  = lend_port_q;
      done_entry = lend_entry_q;
    end
  end

  always_comb begin
    state_d = state_q;
    refetch_request = '0;

    // Claims, stored words and slice results
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (claim[s] && live[s] && !state_d[claim_slot[s]].ref_valid &&
          !(state_q[claim_slot[s]].retried && (state_q[claim_slot[s]].avoid == SliceWidth'(s)) &&
            several_live)) begin
        state_d[claim_slot[s]].ref_valid = 1'b1;
        state_d[claim_slot[s]].ref_slice = SliceWidth'(s);
      end
    end
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (buf_fire[s] && buf_write[s] && live[s]) begin
        state_d[word[s].slot].stored = state_q[word[s].slot].stored + 1'b1;
        if (promote[s]) begin
          state_d[word[s].slot].ref_valid = 1'b1;
          state_d[word[s].slot].ref_slice = SliceWidth'(s);
        end
      end
      if (report[s]) begin
        state_d[compare_q[s].slot].done[s] = 1'b1;
        state_d[compare_q[s].slot].ok[s]   = report_ok[s];
      end
    end

    // Act on the verdict
    if (decision_a.send && !verdict_state.replay) begin
      state_d[verdict_slot].decided = 1'b1;
    end
    if ((decision_a.send || decision_a.error) && verdict_state.replay) begin
      state_d[verdict_slot] = '0;
    end
    if (decision_a.refetch) begin
      // A replay fetched again in TMR takes its reference from another slice
      if (verdict_state.replay) begin
        state_d[verdict_slot].retried = 1'b1;
        state_d[verdict_slot].avoid   = verdict_state.ref_slice;
      end
      state_d[verdict_slot].ref_valid = 1'b0;
      state_d[verdict_slot].ref_slice = '0;
      state_d[verdict_slot].stored = '0;
      state_d[verdict_slot].done = '0;
      state_d[verdict_slot].ok = '0;
      state_d[verdict_slot].fetchers = '0;
      refetch_request[verdict_slot] = 1'b1;
    end

    // The replicator hands a read to the slices live when it takes the op, and to no other
    if (refetch.valid && refetch.ready) begin
      state_d[refetch.op.slot].fetchers = member.live;
    end

    // Close sent slots and open new ones
    if (release_sent) begin
      state_d[release_slot] = '0;
    end
    if (open.valid) begin
      state_d[open.slot] = '0;
      state_d[open.slot].open = 1'b1;
      state_d[open.slot].words = words_of(open.len);
      state_d[open.slot].fetchers = member.live;
    end
    if (replay_take) begin
      state_d[replay_slot] = '0;
      state_d[replay_slot].open = 1'b1;
      state_d[replay_slot].replay = 1'b1;
      state_d[replay_slot].words = words_of(replay.req_len);
      refetch_request[replay_slot] = 1'b1;
    end

    // A borrowed slot returns to its response, which is fetched again
    if (lend_back_i) begin
      state_d[lend_slot_q] = '0;
      state_d[lend_slot_q].open = 1'b1;
      state_d[lend_slot_q].words = lend_words_q;
      refetch_request[lend_slot_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= '0;
      state_parity_q <= '0;
    end else begin
      state_q <= state_d;
      for (int unsigned x = 0; x < NumSlots; x++) begin
        state_parity_q[x] <= ^state_d[x];
      end
    end
  end

  // Check every slot's state
  always_comb begin
    for (int unsigned x = 0; x < NumSlots; x++) begin
      state_bad[x] = ((^state_q[x]) != state_parity_q[x]) ||
          (state_q[x].stored > state_q[x].words) ||
          (state_q[x].ref_valid && (state_q[x].ref_slice >= SliceWidth'(NumSlices))) ||
          (state_q[x].avoid >= SliceWidth'(NumSlices));
      open_mask[x] = state_q[x].open;
      decided_mask[x] = state_q[x].decided;
    end
  end

  assign holding = open_mask & ~decided_mask;


  // ---------------------------------------------------------------------------
  // Descriptors, release and repeated fetches
  // ---------------------------------------------------------------------------

  always_comb begin
    open_desc = '0;
    open_desc.node = open.node;
    open_desc.seq = open.seq;
    open_desc.tag = open.tag;
    open_desc.len = open.len;
    open_desc.addr = open.addr;
    open_desc.port = open.port;
    replay_desc = '0;
    replay_desc.len = replay.req_len;
    replay_desc.addr = replay.req_addr;
    replay_desc.port = replay.req_port;
    replay_desc.replay = 1'b1;
    replay_desc.entry = replay.req_entry;
  end

  assign desc_read[2] = go && verdict_state.replay;
  assign desc_read_slot[2] = verdict_slot;

  qtm_read_cmp_desc u_desc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_i        (open.valid || (replay_take && slot.alloc_valid)),
      .write_slot_i   (open.valid ? open.slot : slot.alloc_slot),
      .write_desc_i   (open.valid ? open_desc : replay_desc),
      .release_read_i (desc_read[0]),
      .release_slot_i (desc_read_slot[0]),
      .release_check_i(desc_check[0]),
      .release_desc_o (desc_read_data[0]),
      .refetch_read_i (desc_read[1]),
      .refetch_slot_i (desc_read_slot[1]),
      .refetch_check_i(desc_check[1]),
      .refetch_desc_o (desc_read_data[1]),
      .done_read_i    (desc_read[2]),
      .done_slot_i    (desc_read_slot[2]),
      .done_desc_o    (desc_read_data[2]),
      .parity_err_o   (desc_parity_err)
  );

  qtm_read_cmp_release u_release (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .halt_i     (halt_i),
      .open_i     (open.valid),
      .open_slot_i(open.slot),
      .open_port_i(open.port),
      .decided_i  (decided_mask),
      .read_o     (desc_read[0]),
      .read_slot_o(desc_read_slot[0]),
      .check_o    (desc_check[0]),
      .read_desc_i(desc_read_data[0]),
      .rsp        (rsp),
      .sent_o     (release_sent),
      .sent_slot_o(release_slot),
      .fatal_o    (release_fatal)
  );

  qtm_read_cmp_refetch u_refetch (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .halt_i     (halt_i),
      .request_i  (refetch_request),
      .read_o     (desc_read[1]),
      .read_slot_o(desc_read_slot[1]),
      .check_o    (desc_check[1]),
      .read_desc_i(refetch_desc),
      .refetch    (refetch),
      .fatal_o    (refetch_fatal)
  );

  // Answer a replay, and free the slot of one that failed
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_port_q  <= 1'b0;
      done_entry_q <= '0;
      done_err_q   <= 1'b0;
      done_slot_q  <= '0;
      free_valid_q <= 1'b0;
      free_slot_q  <= '0;
    end else begin
      done_valid_q <= verdict_state.replay && (decision_a.send || decision_a.error);
      done_port_q  <= done_port;
      done_entry_q <= done_entry;
      done_err_q   <= decision_a.error;
      done_slot_q  <= verdict_slot;
      free_valid_q <= verdict_state.replay && decision_a.error;
      free_slot_q  <= verdict_slot;
    end
  end

  assign replay.done_valid = done_valid_q;
  assign replay.done_port = done_port_q;
  assign replay.done_entry = done_entry_q;
  assign replay.done_err = done_err_q;
  assign replay.done_slot = done_slot_q;
  assign slot.free_valid = free_valid_q;
  assign slot.free_slot = free_slot_q;

  // ---------------------------------------------------------------------------
  // Vote-outs, events and checks
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      voteout_q      <= '0;
      voteout_halt_q <= 1'b0;
    end else begin
      voteout_q      <= decision_a.voteout;
      voteout_halt_q <= decision_a.halt;
    end
  end

  assign voteout.req = voteout_q;
  assign voteout.reason = '{default: VO_MISCOMPARE};
  assign voteout.halt = voteout_halt_q;

  always_comb begin
    fatal_d = desc_parity_err || release_fatal || refetch_fatal || (fetch_fatal != '0) ||
        (state_bad != '0) || (rsp_missing != '0);
  end

  // Report fatal errors first, then verdicts that were not a plain release
  always_comb begin
    evt_d = '0;
    if (fatal_d) begin
      evt_d.valid = 1'b1;
      evt_d.code = EVT_PARITY_FATAL;
      evt_d.info[NumSlices-1:0] = fetch_fatal;
      evt_d.info[4] = desc_parity_err;
      evt_d.info[5] = state_bad != '0;
      evt_d.info[6] = release_fatal;
      evt_d.info[7] = refetch_fatal;
      evt_d.info[8] = rsp_missing != '0;
    end else if ((decision_a.voteout != '0) || decision_a.halt || decision_a.refetch ||
                 decision_a.error) begin
      evt_d.valid = 1'b1;
      evt_d.code = EVT_MISCOMPARE;
      evt_d.info[NumSlices-1:0] = decision_a.voteout;
      evt_d.info[4+:SlotWidth] = verdict_slot;
      evt_d.info[12] = decision_a.refetch;
      evt_d.info[13] = decision_a.halt;
      evt_d.info[14] = decision_a.error;
      evt_d.info[15] = verdict_state.replay;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      evt_q <= '0;
    end else begin
      evt_q <= evt_d;
    end
  end

  assign evt.evt = evt_q;

  // Register the rail pairs of both copies
  always_comb begin
    for (int unsigned i = 0; i < DecisionWidth; i++) begin
      decision_pairs[i] = {decision_a_q[i], !decision_b_q[i]};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      compare_pairs_q <= '{default: RailGood};
      decision_a_q    <= '0;
      decision_b_q    <= '0;
      fatal_q         <= 1'b0;
    end else begin
      compare_pairs_q <= compare_pairs_d;
      decision_a_q    <= decision_a;
      decision_b_q    <= decision_b;
      fatal_q         <= fatal_d;
    end
  end

  qtm_tworail_tree #(
      .Num(CompareRails)
  ) u_compare_tree (
      .rails_i(compare_pairs_q),
      .z_o    (compare_z)
  );

  qtm_tworail_tree #(
      .Num(DecisionWidth)
  ) u_decision_tree (
      .rails_i(decision_pairs),
      .z_o    (decision_z)
  );

  assign rails = {decision_z, compare_z};
  assign check.rails = rails;
  assign check.fatal = fatal_q;

  logic unused;
  assign unused = ^{cfg_i, verdict_state.open, verdict_state.decided, verdict_state.stored, verdict_state.avoid,
                    verdict_state.words, buf0.rsp_rpar, buf1.rsp_rpar, buf2.rsp_rpar, buf0.rsp_corrected,
                    buf1.rsp_corrected, buf2.rsp_corrected, buf0.rsp_uncorrectable,
                    buf1.rsp_uncorrectable, buf2.rsp_uncorrectable};

endmodule
