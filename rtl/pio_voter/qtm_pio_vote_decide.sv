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
    input op_num_t tail_i,
    input op_num_t [NumSlices-1:0] done_i,
    input logic [NumSlices-1:0] bad_i,
    input logic [NumSlices-1:0] expired_i,
    input logic dissent_valid_i,
    input op_num_t dissent_num_i,
    input logic [NumSlices-1:0] dissent_mask_i,
    output decision_t decision_o
);

  localparam int unsigned CountWidth = $clog2(NumSlices + 1);

  typedef logic [CountWidth-1:0] count_t;

  function automatic count_t popcount(input logic [NumSlices-1:0] mask);
    count_t total;
    total = '0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      total = total + count_t'(mask[s]);
    end
    return total;
  endfunction

  op_num_t held;
  logic head_valid;
  logic dissent_here;
  logic [NumSlices-1:0] present;
  logic [NumSlices-1:0] bad_here;
  logic [NumSlices-1:0] agree_entry;
  logic [NumSlices-1:0] agree_dissent;
  logic [NumSlices-1:0] missing;
  logic [NumSlices-1:0] timed_out;
  logic [NumSlices-1:0] pair_probation;
  logic [NumSlices-1:0] winner;
  count_t live_count;
  count_t present_count;
  count_t entry_count;
  count_t dissent_count;
  count_t minimum;
  logic ready;
  decision_t decision;

  // Classify every live slice at the head op
  always_comb begin
    held         = tail_i - head_i;
    head_valid   = held != '0;
    dissent_here = dissent_valid_i && (dissent_num_i == head_i);
    for (int unsigned s = 0; s < NumSlices; s++) begin
      op_num_t distance;
      distance    = done_i[s] - head_i;
      present[s]  = live_i[s] && (distance != '0);
      bad_here[s] = present[s] && bad_i[s] && (distance == op_num_t'(1));
    end
    agree_entry   = present & ~bad_here;
    agree_dissent = bad_here & dissent_mask_i & {NumSlices{dissent_here}};
    missing       = live_i & ~present;
    live_count    = popcount(live_i);
    timed_out     = (live_count > count_t'(1)) ? (missing & expired_i) : '0;
    present_count = popcount(present);
    entry_count   = popcount(agree_entry);
    dissent_count = popcount(agree_dissent);
    minimum       = allow_simplex_i ? count_t'(1) : count_t'(2);
    ready         = go_i && head_valid && ((missing & ~timed_out) == '0) && (present_count != '0);
  end

  // Apply the outcome table
  always_comb begin
    decision       = '0;
    pair_probation = probation_i & present;
    winner         = present & ~pair_probation;
    if (ready) begin
      if (entry_count >= count_t'(2) || (live_count == count_t'(1) && entry_count == count_t'(1)))
          begin
        decision.execute = 1'b1;
        decision.voteout = live_i & ~agree_entry;
      end else if (dissent_count >= count_t'(2) ||
                   (live_count == count_t'(1) && dissent_count == count_t'(1))) begin
        decision.execute     = 1'b1;
        decision.use_dissent = 1'b1;
        decision.voteout     = live_i & ~agree_dissent;
      end else if (live_count == count_t'(1)) begin
        decision.halt = 1'b1;
      end else if (present_count == count_t'(1)) begin
        // One copy and the rest absent
        if (live_count == count_t'(3)) begin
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
            decision.halt = 1'b1;
          end
        end else if (pair_probation != '0 && (probation_i & timed_out) == '0) begin
          decision.discard = 1'b1;
          decision.voteout = present;
        end else begin
          decision.halt = 1'b1;
        end
      end else if (present_count == count_t'(2)) begin
        // Two differing copies, settled by the probation bit
        if (popcount(pair_probation) == count_t'(1)) begin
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
        decision.halt = 1'b1;
      end

      // Halt rather than break the policy
      if (!decision.halt && decision.voteout != '0 && (live_count - popcount(
              decision.voteout
          )) < minimum) begin
        decision = '0;
        decision.halt = 1'b1;
      end
      if (decision.halt) begin
        decision.execute     = 1'b0;
        decision.use_dissent = 1'b0;
        decision.discard     = 1'b0;
        decision.voteout     = '0;
      end
      decision.skew = decision.discard ||
          ((decision.voteout != '0) && ((decision.voteout & ~timed_out) == '0));
    end
  end

  assign decision_o = decision;

endmodule
