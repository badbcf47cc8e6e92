// PIO voter head decision

(* keep_hierarchy = "yes" *)
module qtm_pio_vote_decide
  import qtm_pkg::*;
  import qtm_pio_voter_pkg::*;
(
    input logic go_i,
    input logic allow_simplex_i,
    input logic [NumSlices-1:0] live_i,
    input logic [NumSlices-1:0] probation_i,
    input op_num_t head_i,
    input op_num_t head_next_i,
    input op_num_t tail_i,
    input op_num_t [NumSlices-1:0] done_i,
    input logic [NumSlices-1:0] bad_i,
    input logic [NumSlices-1:0] expired_i,
    input logic dissent_valid_i,
    input op_num_t dissent_num_i,
    input logic [NumSlices-1:0] dissent_mask_i,
    output decision_t decision_o
);

  typedef logic [NumSlices-1:0] mask_t;

  function automatic logic at_least_two(input mask_t mask);
    return (mask[0] && mask[1]) || (mask[0] && mask[2]) || (mask[1] && mask[2]);
  endfunction

  function automatic logic exactly_one(input mask_t mask);
    return (mask != '0) && !at_least_two(mask);
  endfunction

  logic head_valid;
  logic dissent_here;
  mask_t present;
  mask_t bad_here;
  mask_t agree_entry;
  mask_t agree_dissent;
  mask_t missing;
  mask_t timed_out;
  mask_t pair_probation;
  mask_t winner;
  mask_t remaining;
  logic single_live;
  logic triple_live;
  logic ready;
  decision_t decision;

  // Classify every live slice at the head op
  always_comb begin
    head_valid   = tail_i != head_i;
    dissent_here = dissent_valid_i && (dissent_num_i == head_i);
    for (int unsigned s = 0; s < NumSlices; s++) begin
      present[s]  = live_i[s] && (done_i[s] != head_i);
      bad_here[s] = present[s] && bad_i[s] && (done_i[s] == head_next_i);
    end
    agree_entry   = present & ~bad_here;
    agree_dissent = bad_here & dissent_mask_i & {NumSlices{dissent_here}};
    missing       = live_i & ~present;
    single_live   = exactly_one(live_i);
    triple_live   = &live_i;
    timed_out     = single_live ? '0 : (missing & expired_i);
    ready         = go_i && head_valid && ((missing & ~timed_out) == '0) && (present != '0);
  end

  // Apply the outcome table
  always_comb begin
    decision       = '0;
    remaining      = '0;
    pair_probation = probation_i & present;
    winner         = present & ~pair_probation;
    if (ready) begin
      if (at_least_two(agree_entry) || (single_live && agree_entry != '0)) begin
        decision.execute    = 1'b1;
        decision.voteout    = live_i & ~agree_entry;
        decision.miscompare = (decision.voteout & present) != '0;
      end else if (at_least_two(agree_dissent) || (single_live && agree_dissent != '0)) begin
        decision.execute     = 1'b1;
        decision.use_dissent = 1'b1;
        decision.voteout     = live_i & ~agree_dissent;
        decision.miscompare  = (decision.voteout & present) != '0;
      end else if (single_live) begin
        decision.halt       = 1'b1;
        decision.miscompare = 1'b1;
      end else if (exactly_one(present)) begin
        // One copy and the rest absent
        if (triple_live) begin
          decision.discard = 1'b1;
          decision.voteout = present;
        end else if ((probation_i & timed_out) != '0 && pair_probation == '0) begin
          decision.voteout = timed_out;
          if ((present & agree_entry) != '0) begin
            decision.execute = 1'b1;
          end else if ((present & agree_dissent) != '0) begin
            decision.execute     = 1'b1;
            decision.use_dissent = 1'b1;
          end else begin
            decision.halt       = 1'b1;
            decision.miscompare = 1'b1;
          end
        end else if (pair_probation != '0 && (probation_i & timed_out) == '0) begin
          decision.discard = 1'b1;
          decision.voteout = present;
        end else begin
          decision.halt = 1'b1;
        end
      end else if (!(&present)) begin
        // Two differing copies, settled by the probation bit
        decision.miscompare = 1'b1;
        if (exactly_one(pair_probation)) begin
          decision.voteout = pair_probation | timed_out;
          if ((winner & agree_entry) != '0) begin
            decision.execute = 1'b1;
          end else if ((winner & agree_dissent) != '0) begin
            decision.execute     = 1'b1;
            decision.use_dissent = 1'b1;
          end else begin
            decision.halt = 1'b1;
          end
        end else begin
          decision.halt = 1'b1;
        end
      end else begin
        decision.halt       = 1'b1;
        decision.miscompare = 1'b1;
      end

      // Mark the slices that go for skew, a discarded op's presenter included
      decision.skew = decision.discard ? decision.voteout : timed_out;

      // Halt rather than break the policy
      remaining = live_i & ~decision.voteout;
      if (!decision.halt && decision.voteout != '0 &&
          (allow_simplex_i ? (remaining == '0) : !at_least_two(
              remaining
          ))) begin
        decision.halt = 1'b1;
      end
      if (decision.halt) begin
        decision.execute     = 1'b0;
        decision.use_dissent = 1'b0;
        decision.discard     = 1'b0;
        decision.voteout     = '0;
      end
    end
  end

  assign decision_o = decision;

endmodule
