// Resend rounds and parked first sends

module qtm_tx_round
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Entry state
    input ent_state_e ent_state_i[TxEntries],
    input ent_state_e ent_state_next_i[TxEntries],
    input logic [NodeWidth-1:0] ent_dst_i[TxEntries],
    input logic ent_fail_i[TxEntries],
    input logic load_i,
    input logic [TxEntryWidth-1:0] load_entry_i,
    input logic [NodeWidth-1:0] load_dst_i,
    input logic [TxEntries-1:0] sent_i,

    // Timers that ran out, and first sends parked by their registers
    input logic [TxEntries-1:0] due_i,
    input logic [TxEntries-1:0] park_i,
    input logic [TxEntries-1:0] rsp_i,
    input logic [TxEntries-1:0] in_np_i,
    input logic [TxEntries-1:0] in_cp_i,

    // Resends in sequence order per destination, one a cycle
    output logic push_valid_o,
    output logic [TxEntryWidth-1:0] push_entry_o,
    output logic [TxEntries-1:0] push_hits_o,

    // First sends in registers, held while an older packet of their destination waits
    input  logic [TxEntryWidth-1:0] first_entry_i  [FirstSends],
    output logic [  FirstSends-1:0] first_blocked_o,

    output logic [TxEntries-1:0] prior_o  [TxEntries],
    output logic [TxEntries-1:0] pending_o,
    output logic [TxEntries-1:0] parked_o,
    output logic [TxEntries-1:0] first_o
);

  // Older packets of the same destination. Bit j of row i is set while entry j is older than
  // entry i and goes to the same node. A table loads one destination's packets in sequence
  // order, so this order is sequence order.
  logic [TxEntries-1:0] prior_q  [TxEntries];
  logic [TxEntries-1:0] same_dst;

  always_comb begin
    for (int unsigned i = 0; i < TxEntries; i++) begin
      same_dst[i] = (ent_state_i[i] != EntFree) && (ent_dst_i[i] == load_dst_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < TxEntries; i++) begin
        prior_q[i] <= '0;
      end
    end else if (load_i) begin
      for (int unsigned i = 0; i < TxEntries; i++) begin
        if (load_entry_i == TxEntryWidth'(i)) begin
          prior_q[i] <= same_dst & ~(TxEntries'(1) << i);
        end else begin
          prior_q[i][load_entry_i] <= 1'b0;
        end
      end
    end
  end

  // Only the oldest packet of a destination decides a resend. A packet whose timer ran out
  // waits until every older packet of its node is queued for a resend ahead of it, so a round
  // holds the oldest packet and the younger ones whose timers ran out behind it.
  logic [TxEntries-1:0] pending_q;
  logic [TxEntries-1:0] parked_q;
  logic [TxEntries-1:0] first_q;
  logic [TxEntries-1:0] live;
  logic [TxEntries-1:0] blocking;
  logic [TxEntries-1:0] unsent;
  logic [TxEntries-1:0] ahead;
  logic [TxEntries-1:0] ready;
  logic [TxEntries-1:0] releasable;

  always_comb begin
    for (int unsigned i = 0; i < TxEntries; i++) begin
      live[i] = (ent_state_i[i] != EntFree) && !ent_fail_i[i];
      blocking[i] = live[i] && !pending_q[i];
      unsent[i] = live[i] && ((ent_state_i[i] != EntSent) || due_i[i] || pending_q[i]);
      ahead[i] = live[i] && (due_i[i] || (pending_q[i] && !first_q[i]) || parked_q[i] ||
          in_np_i[i] || ((ent_state_i[i] == EntRetry) && !pending_q[i]));
    end
    for (int unsigned i = 0; i < TxEntries; i++) begin
      ready[i] = due_i[i] && ((prior_q[i] & blocking) == '0);
    end
  end

  // A parked first send leaves once every older packet of its node has been sent, or at once
  // when its destination failed. A parked read response leaves as soon as no older packet of its
  // node waits for a resend, is parked or sits in a new packet register, because the retry
  // register hands it to the response register behind the older responses.
  always_comb begin
    for (int unsigned i = 0; i < TxEntries; i++) begin
      releasable[i] = parked_q[i] && (ent_fail_i[i] ||
          ((prior_q[i] & (rsp_i[i] ? ahead : unsent)) == '0));
    end
  end

  // Take one a cycle, resends first. At most one packet of a destination is ready at a time.
  logic [TxEntries-1:0] candidates;

  assign candidates = (ready != '0) ? ready : releasable;

  always_comb begin
    push_valid_o = 1'b0;
    push_entry_o = '0;
    push_hits_o  = '0;
    for (int unsigned i = 0; i < TxEntries; i++) begin
      if (candidates[i] && !push_valid_o) begin
        push_valid_o   = 1'b1;
        push_entry_o   = TxEntryWidth'(i);
        push_hits_o[i] = 1'b1;
      end
    end
  end

  // Follow a packet from its push until it leaves, and mark parked first sends until they leave
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pending_q <= '0;
      parked_q  <= '0;
      first_q   <= '0;
    end else begin
      for (int unsigned i = 0; i < TxEntries; i++) begin
        pending_q[i] <= (pending_q[i] || push_hits_o[i]) && !sent_i[i] &&
            (ent_state_next_i[i] != EntFree);
        parked_q[i] <= (parked_q[i] || park_i[i]) && !push_hits_o[i] &&
            (ent_state_next_i[i] != EntFree);
        first_q[i] <= (first_q[i] || park_i[i]) && !sent_i[i] && (ent_state_next_i[i] != EntFree);
      end
    end
  end

  // Hold a first send while an older packet of its destination waits to be sent again or is
  // parked. A new response need not wait for an older first send whose slot read has begun,
  // because it cannot pass that one.
  logic [TxEntries-1:0] waiting;
  logic [TxEntries-1:0] waiting_rsp;

  assign waiting = due_i | pending_q | parked_q;
  assign waiting_rsp = due_i | (pending_q & ~(first_q & in_cp_i)) | parked_q;

  always_comb begin
    for (int unsigned n = 0; n < FirstSends; n++) begin
      first_blocked_o[n] = (prior_q[first_entry_i[n]] &
          ((n == NewPackets) ? waiting_rsp : waiting)) != '0;
    end
  end

  assign prior_o   = prior_q;
  assign pending_o = pending_q;
  assign parked_o  = parked_q;
  assign first_o   = first_q;

endmodule
