// Own packets on the link

module qtm_tx_link
  import qtm_pkg::*;
  import qtm_tx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic port_down_i,
    input logic peer_down_i,
    input logic link_dead_i,
    input logic link_stuck_i,
    input logic own_done_i,
    input logic sent_valid_i,
    input logic [TxEntryWidth-1:0] sent_entry_i,
    input ent_state_e ent_state_i[TxEntries],
    input logic ent_fail_i[TxEntries],
    input logic ent_move_i[TxEntries],
    input logic [TxEntries-1:0] ent_lane_i,
    input logic [TxEntries-1:0] ent_relay_i,
    input logic [TxEntries-1:0] ent_gen_i,
    input logic [TxEntries-1:0] expire_hits_i,
    input logic ack_apply_i,
    input logic [TxEntryWidth-1:0] ack_entry_i,

    // Committed read response whose packet has not started
    input logic cp_own_i,
    input logic cp_orphan_i,
    input logic [TxEntryWidth-1:0] cp_entry_i,
    input logic cp_take_i,
    input logic cp_fail_i,
    output logic cp_cancel_o,
    output logic cp_cancel_free_o,

    // Action stage
    input logic action_go_i,
    input action_e action_i,
    input logic [TxEntries-1:0] action_select_i,
    input logic action_replay_i,

    output logic own_down_o,
    output logic dead_both_o,
    output logic pipe_valid_o,
    output logic pipe_pop_o,
    output logic [TxEntryWidth-1:0] pipe_head_o,
    output logic pipe_live_o,
    output logic [LinkPipeCountWidth-1:0] skip_o,
    output logic relay_go_o,
    output logic [TxEntryWidth-1:0] relay_entry_o,
    output logic relay_busy_o,
    output logic [TxEntries-1:0] relay_fetch_o,
    output logic [TxEntries-1:0] onlink_o,
    output logic moved_onlink_o,
    output logic [TxEntries-1:0] stuck_due_o,
    output logic pipe_overflow_o,
    output logic parity_err_o
);

  // Own port counts as down only while the peer port is up
  logic own_down;
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      own_down <= 1'b0;
    end else begin
      own_down <= port_down_i && !peer_down_i;
    end
  end

  // With both ports down each table keeps its own packets. Those that meet a beat stalled past
  // the limit are counted as sent there, so that their timers run and the retry limits are reached.
  logic dead_both;
  assign dead_both = link_dead_i && peer_down_i && !own_down;

  // Track own packets scheduled on the link until their last beat is taken. Each carries the
  // allocation bit of its entry, so that a late beat of a freed entry starts no timer.
  logic pipe_valid;
  logic pipe_pop;
  logic done_pop;
  logic down_pop;
  logic move_pop;
  logic early_pop;
  logic [TxEntryWidth-1:0] pipe_head;
  logic pipe_head_gen;
  logic pipe_live;
  logic [LinkPipeCountWidth-1:0] pipe_count;
  logic [LinkPipeCountWidth-1:0] own_skip_q;

  qtm_tx_fifo #(
      .Width (TxEntryWidth + 1),
      .Depth (LinkPipeDepth),
      .Writes(1)
  ) u_pipe_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .push_i(sent_valid_i),
      .data_i({ent_gen_i[sent_entry_i], sent_entry_i}),
      .valid_o(pipe_valid),
      .pop_i(pipe_pop),
      .data_o({pipe_head_gen, pipe_head}),
      .count_o(pipe_count),
      .overflow_o(pipe_overflow_o),
      .parity_err_o(parity_err_o)
  );

  // Take a packet off at its last beat, or at once while the port is down. One taken early is
  // counted, and as many later last beats are skipped, because its beats may still leave.
  assign done_pop = own_done_i && (own_skip_q == '0);
  assign down_pop = pipe_valid && !done_pop && (own_down || dead_both);

  // Take a packet of a rebound destination off a stuck link too, and let it time out at once, so
  // that its resend round sends it on the peer port in sequence order. If the link resumes, the
  // rest of its copy still leaves here.
  assign move_pop = pipe_valid && !done_pop && !down_pop && link_stuck_i && ent_move_i[pipe_head];
  assign early_pop = down_pop || move_pop;
  assign pipe_pop = done_pop || early_pop;
  assign pipe_live = (ent_gen_i[pipe_head] == pipe_head_gen) &&
      (ent_state_i[pipe_head] == EntSent) && !ent_lane_i[pipe_head];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      own_skip_q <= '0;
    end else begin
      own_skip_q <= own_skip_q - LinkPipeCountWidth'(own_done_i && (own_skip_q != '0)) +
          LinkPipeCountWidth'(early_pop);
    end
  end

  // Take back the committed response of a down port before it starts, together with its slot
  // read, and relay it behind the packets of the pipe, so that it reaches the peer port ahead of
  // the later responses with the slot it holds. A response left by the peer on this port is taken
  // back too, and its slot freed, because the peer's timer replays it. So is one whose destination
  // failed, which the response register no longer shows as own or orphan.
  logic cp_relay_q;
  logic [TxEntryWidth-1:0] cp_relay_entry_q;
  logic cp_relay_go;
  logic cp_move;
  logic cp_move_go;

  // Take back one whose destination was rebound to the peer port as well. The pipe of a live
  // port is not relayed, so it goes to the action stage at once, which holds it while a moved
  // packet is still on this link.
  assign cp_move = cp_own_i && ent_move_i[cp_entry_i] && !own_down && !cp_relay_q;
  assign cp_cancel_o = ((own_down && cp_own_i) || cp_move || cp_orphan_i || cp_fail_i) &&
      !cp_take_i;
  assign cp_cancel_free_o = !cp_own_i;
  assign cp_relay_go = cp_relay_q && !pipe_valid;
  assign cp_move_go = cp_move && !cp_take_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cp_relay_q <= 1'b0;
      cp_relay_entry_q <= '0;
    end else if (cp_cancel_o && cp_own_i && own_down) begin
      cp_relay_q <= 1'b1;
      cp_relay_entry_q <= cp_entry_i;
    end else if (cp_relay_go) begin
      cp_relay_q <= 1'b0;
    end
  end

  // Relay the packets held behind a stalled beat through the retry queue, in the order they were
  // scheduled. Queued packets wait until every relay has been handed to the peer port, so that no
  // later packet to a destination overtakes them.
  logic pipe_relay_go;

  assign pipe_relay_go = own_down && down_pop && pipe_live && !ent_fail_i[pipe_head] &&
      !expire_hits_i[pipe_head] && !(ack_apply_i && (ack_entry_i == pipe_head));
  assign relay_go_o = pipe_relay_go || cp_relay_go || cp_move_go;
  always_comb begin
    if (cp_relay_go) begin
      relay_entry_o = cp_relay_entry_q;
    end else if (cp_move_go) begin
      relay_entry_o = cp_entry_i;
    end else begin
      relay_entry_o = pipe_head;
    end
  end

  // A relayed response whose slot was drained is fetched again before the peer gets it. Only the
  // queued packets to its node wait for it.
  logic [TxEntries-1:0] relay_fetch_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      relay_fetch_q <= '0;
    end else if (action_go_i) begin
      for (int unsigned i = 0; i < TxEntries; i++) begin
        if (action_select_i[i]) begin
          relay_fetch_q[i] <= (action_i == ActRelay) && action_replay_i;
        end
      end
    end
  end

  assign relay_busy_o  = pipe_valid || (ent_relay_i != '0) || cp_relay_q;
  assign relay_fetch_o = relay_fetch_q;

  // Mark the entries scheduled here until their copy leaves the pipe
  logic [TxEntries-1:0] onlink_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      onlink_q <= '0;
    end else begin
      for (int unsigned i = 0; i < TxEntries; i++) begin
        if (sent_valid_i && (sent_entry_i == TxEntryWidth'(i))) begin
          onlink_q[i] <= 1'b1;
        end else if (pipe_pop && (pipe_head == TxEntryWidth'(i))) begin
          onlink_q[i] <= 1'b0;
        end
      end
    end
  end

  assign onlink_o = onlink_q;

  // Keep a packet taken off a stuck link due until its round takes it
  logic [TxEntries-1:0] stuck_due_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stuck_due_q <= '0;
    end else begin
      for (int unsigned i = 0; i < TxEntries; i++) begin
        if (move_pop && pipe_live && (pipe_head == TxEntryWidth'(i))) begin
          stuck_due_q[i] <= 1'b1;
        end else if (expire_hits_i[i] || (ent_state_i[i] != EntSent) || ent_fail_i[i]) begin
          stuck_due_q[i] <= 1'b0;
        end
      end
    end
  end

  assign stuck_due_o = stuck_due_q;

  // Report a moved packet still on this link or not yet in its resend round
  always_comb begin
    moved_onlink_o = stuck_due_q != '0;
    for (int unsigned i = 0; i < TxEntries; i++) begin
      moved_onlink_o = moved_onlink_o || (onlink_q[i] && ent_move_i[i]);
    end
  end

  assign own_down_o = own_down;
  assign dead_both_o = dead_both;
  assign pipe_valid_o = pipe_valid;
  assign pipe_pop_o = pipe_pop;
  assign pipe_head_o = pipe_head;
  assign pipe_live_o = pipe_live;
  assign skip_o = own_skip_q;

  logic unused;
  assign unused = ^pipe_count;

endmodule
