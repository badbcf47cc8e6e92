// PIO voter control core

(* keep_hierarchy = "yes" *)
module qtm_pio_vote_core
  import qtm_pkg::*;
  import qtm_pio_voter_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,
    input logic allow_simplex_i,
    input logic [NumSlices-1:0] member_live_i,
    input logic [NumSlices-1:0] probation_i,
    input logic exec_ready_i,
    input logic [NumSlices-1:0] stage_valid_i,
    // Only the write flag and the address take part
    /* verilator lint_off UNUSEDSIGNAL */
    input pio_op_t [NumSlices-1:0] stage_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NumSlices-1:0] agree_entry_i,
    input logic [NumSlices-1:0] agree_dissent_i,
    input logic [NumSlices-1:0] passed_i,
    output vote_state_t state_o,
    output vote_state_t state_d_o,
    output logic [NumSlices-1:0] live_o,
    output logic accept_o,
    output logic go_o,
    output logic flush_o,
    output op_num_t held_o,
    output op_num_t [NumSlices-1:0] distance_o,
    output logic [NumSlices-1:0] compare_valid_o,
    output logic [NumSlices-1:0] dissent_here_o,
    output logic [NumSlices-1:0] lead_o,
    output logic [NumSlices-1:0] follow_stage_o,
    output logic [NumSlices-1:0] capture_o,
    output logic [NumSlices-1:0] record_o,
    output logic [NumSlices-1:0] agree_early_o,
    output logic [NumSlices-1:0] join_early_o,
    output logic [NumSlices-1:0] other_early_o,
    output logic [NumSlices-1:0] allocate_early_o,
    output decision_t decision_o
);

  localparam op_num_t FullCount = op_num_t'(VoterDepth);

  vote_state_t state_q;
  vote_state_t state_d;

  logic [NumSlices-1:0] live;
  logic accept;
  logic live_changed;
  logic flush;
  logic settle;
  logic go;
  logic kill;
  op_num_t held;
  op_num_t live_max;
  op_num_t [NumSlices-1:0] distance;
  logic [NumSlices-1:0] below_tail;
  logic [NumSlices-1:0] rendezvous;
  logic [NumSlices-1:0] dissent_here;
  logic [NumSlices-1:0] compare_valid;
  logic [NumSlices-1:0] candidate;
  logic [NumSlices-1:0] lead;
  logic [NumSlices-1:0] follow_stage;
  logic [NumSlices-1:0] follower;
  logic leader_taken;
  logic [NumSlices-1:0] agree_early;
  logic [NumSlices-1:0] join_early;
  logic [NumSlices-1:0] other_early;
  logic [NumSlices-1:0] allocate_early;
  logic [NumSlices-1:0] agree;
  logic [NumSlices-1:0] join_dissent;
  logic [NumSlices-1:0] other;
  logic [NumSlices-1:0] allocate;
  logic [NumSlices-1:0] record;
  decision_t decision;

  // Take ops of live slices while running
  assign live   = member_live_i & ~state_q.sent;
  assign accept = enable_i && !state_q.halted;
  assign held   = state_q.tail - state_q.head;

  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    assign distance[s] = state_q.done[s] - state_q.head;
    assign below_tail[s] = distance[s] < held;
    assign rendezvous[s] = is_rendezvous_write(stage_op_i[s]);
    assign dissent_here[s] = state_q.dissent_valid && (state_q.dissent_num == state_q.done[s]);
    assign compare_valid[s] = stage_valid_i[s] && live[s] && (below_tail[s] || follow_stage[s]);
  end

  // Find how far the live slices reach
  always_comb begin
    live_max = '0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (live[s] && distance[s] > live_max) begin
        live_max = distance[s];
      end
    end
  end

  // Drop the ops that no live slice presented, a cycle after the mask changed.
  // The op numbers stand still meanwhile, so the reach can be registered.
  assign live_changed = live != state_q.live_prev;
  assign flush = state_q.live_changed && (state_q.live_max < held);

  // Hold records and decisions for two cycles after a change of the live mask
  assign settle = live_changed || state_q.live_changed;
  assign go = accept && !settle && exec_ready_i;

  // Decide the head op
  qtm_pio_vote_decide u_decide (
      .go_i           (go),
      .allow_simplex_i(allow_simplex_i),
      .live_i         (live),
      .probation_i    (probation_i),
      .head_i         (state_q.head),
      .head_next_i    (state_q.head_next),
      .tail_i         (state_q.tail),
      .done_i         (state_q.done),
      .bad_i          (state_q.bad),
      .expired_i      (state_q.expired),
      .dissent_valid_i(state_q.dissent_valid),
      .dissent_num_i  (state_q.dissent_num),
      .dissent_mask_i (state_q.dissent_mask),
      .decision_o     (decision)
  );

  // Hold back every record in a cycle that changes the held ops. The leader
  // choice and the comparison do not wait for this, to keep them off the path.
  assign kill = settle || decision.discard || decision.halt || decision.use_dissent ||
      (decision.voteout != '0);

  // Pick the leader of a new op; later slices with it compare against its copy.
  // This uses last cycle's live mask to stay off the membership path, which is
  // safe because a change of the mask holds back every record.
  always_comb begin
    candidate    = '0;
    lead         = '0;
    follow_stage = '0;
    leader_taken = 1'b0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      candidate[s] = stage_valid_i[s] && state_q.live_prev[s] && !state_q.bad[s] &&
          !(rendezvous[s] && state_q.rdv_valid[s]);
      if (candidate[s] && distance[s] == held && held != FullCount) begin
        if (!leader_taken) begin
          lead[s]      = 1'b1;
          leader_taken = 1'b1;
        end else begin
          follow_stage[s] = 1'b1;
        end
      end
    end
  end

  // Sort every compared copy
  assign follower = candidate & (below_tail | follow_stage);

  qtm_pio_vote_classify u_classify (
      .follower_i     (follower),
      .agree_entry_i  (agree_entry_i),
      .agree_dissent_i(agree_dissent_i),
      .dissent_here_i (dissent_here),
      .dissent_valid_i(state_q.dissent_valid),
      .agree_o        (agree_early),
      .join_o         (join_early),
      .other_o        (other_early),
      .allocate_o     (allocate_early)
  );

  assign agree        = kill ? '0 : agree_early;
  assign join_dissent = kill ? '0 : join_early;
  assign other        = kill ? '0 : other_early;
  assign allocate     = kill ? '0 : allocate_early;
  assign record       = (kill ? '0 : lead) | agree | join_dissent | other | allocate;

  // Update the dissent register
  always_comb begin
    state_d.dissent_valid = state_q.dissent_valid;
    state_d.dissent_num   = state_q.dissent_num;
    state_d.dissent_mask  = state_q.dissent_mask;
    if ((decision.execute || decision.discard) && state_q.dissent_num == state_q.head) begin
      state_d.dissent_valid = 1'b0;
    end
    if ((flush && (state_q.dissent_num - state_q.head) >= state_q.live_max) ||
        (state_q.dissent_mask & state_q.live_prev) == '0) begin
      state_d.dissent_valid = 1'b0;
    end
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (join_dissent[s]) begin
        state_d.dissent_mask[s] = 1'b1;
      end
      if (allocate[s]) begin
        state_d.dissent_valid = 1'b1;
        state_d.dissent_num   = state_q.done[s];
        state_d.dissent_mask  = NumSlices'(1'b1) << s;
      end
    end
  end

  // Advance the op numbers
  always_comb begin
    state_d.head      = state_q.head;
    state_d.head_next = state_q.head_next;
    state_d.tail      = state_q.tail;
    if (decision.execute) begin
      state_d.head      = state_q.head_next;
      state_d.head_next = state_q.head_next + op_num_t'(1);
    end
    if (flush) begin
      state_d.tail = state_q.head + state_q.live_max;
    end else if (decision.discard) begin
      state_d.tail = state_q.head;
    end else if (leader_taken && !kill) begin
      state_d.tail = state_q.tail + op_num_t'(1);
    end
  end

  // Update the per-slice state
  always_comb begin
    state_d.done      = state_q.done;
    state_d.bad       = state_q.bad;
    state_d.rdv_valid = state_q.rdv_valid;
    state_d.rdv_num   = state_q.rdv_num;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (!live[s]) begin
        state_d.done[s] = state_q.head;
      end else if (record[s]) begin
        state_d.done[s] = state_q.done[s] + op_num_t'(1);
      end

      // A new record wins over a clear, because it needs the flag free
      if (!live[s]) begin
        state_d.bad[s] = 1'b0;
      end else if (join_dissent[s] || other[s] || allocate[s]) begin
        state_d.bad[s] = 1'b1;
      end else if ((decision.execute || decision.discard) && distance[s] == op_num_t'(1)) begin
        state_d.bad[s] = 1'b0;
      end

      if (!live[s]) begin
        state_d.rdv_valid[s] = 1'b0;
      end else if (record[s] && rendezvous[s]) begin
        state_d.rdv_valid[s] = 1'b1;
        state_d.rdv_num[s]   = state_q.done[s];
      end else if (((decision.execute || decision.discard) &&
                    state_q.rdv_num[s] == state_q.head) ||
                   (flush && (state_q.rdv_num[s] - state_q.head) >= state_q.live_max)) begin
        state_d.rdv_valid[s] = 1'b0;
      end
    end
  end

  // Track membership, own vote-outs and absent slices past their deadline
  always_comb begin
    state_d.sent         = (state_q.sent & member_live_i) | decision.voteout;
    state_d.halted       = state_q.halted || decision.halt;
    state_d.live_prev    = live;
    state_d.live_changed = live_changed;
    state_d.live_max     = live_max;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      state_d.expired[s] = live[s] && !state_q.bad[s] && !stage_valid_i[s] && below_tail[s] &&
          !kill && (state_q.expired[s] || passed_i[s]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q           <= '0;
      state_q.head_next <= op_num_t'(1);
    end else begin
      state_q <= state_d;
    end
  end

  assign state_o          = state_q;
  assign state_d_o        = state_d;
  assign live_o           = live;
  assign accept_o         = accept;
  assign go_o             = go;
  assign flush_o          = flush;
  assign held_o           = held;
  assign distance_o       = distance;
  assign compare_valid_o  = compare_valid;
  assign dissent_here_o   = dissent_here;
  assign lead_o           = lead;
  assign follow_stage_o   = follow_stage;
  assign capture_o        = candidate & rendezvous;
  assign record_o         = record;
  assign agree_early_o    = agree_early;
  assign join_early_o     = join_early;
  assign other_early_o    = other_early;
  assign allocate_early_o = allocate_early;
  assign decision_o       = decision;

endmodule
