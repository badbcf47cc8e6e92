// Voter decision harness

module qtm_pio_vote_decide_harness
  import qtm_pkg::*;
  import qtm_pio_voter_pkg::*;
(
    input logic                     go_i,
    input logic                     allow_simplex_i,
    input logic    [NumSlices-1:0] live_i,
    input logic    [NumSlices-1:0] probation_i,
    input op_num_t                  head_i,
    input op_num_t                  tail_i,
    input op_num_t [NumSlices-1:0] done_i,
    input logic    [NumSlices-1:0] bad_i,
    input logic    [NumSlices-1:0] expired_i,
    input logic                     dissent_valid_i,
    input op_num_t                  dissent_num_i,
    input logic    [NumSlices-1:0] dissent_mask_i
);

  typedef logic [NumSlices-1:0] mask_t;

  decision_t decision;
  op_num_t head_next;

  assign head_next = head_i + 1'b1;

  qtm_pio_vote_decide u_decide (
      .go_i           (go_i),
      .allow_simplex_i(allow_simplex_i),
      .live_i         (live_i),
      .probation_i    (probation_i),
      .head_i         (head_i),
      .head_next_i    (head_next),
      .tail_i         (tail_i),
      .done_i         (done_i),
      .bad_i          (bad_i),
      .expired_i      (expired_i),
      .dissent_valid_i(dissent_valid_i),
      .dissent_num_i  (dissent_num_i),
      .dissent_mask_i (dissent_mask_i),
      .decision_o     (decision)
  );

  function automatic int unsigned ones(input mask_t mask);
    return int'(mask[0]) + int'(mask[1]) + int'(mask[2]);
  endfunction

  // A slice presented the head op once its count passed it; its copy disagrees with the
  // held one when the core marked it bad at the head, and then may match the dissent copy
  mask_t presented;
  mask_t with_entry;
  mask_t with_dissent;
  mask_t survivors;

  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      presented[s] = live_i[s] && (done_i[s] != head_i);
      with_entry[s] = presented[s] && !(bad_i[s] && (done_i[s] == head_next));
      with_dissent[s] = presented[s] && bad_i[s] && (done_i[s] == head_next) &&
          dissent_mask_i[s] && dissent_valid_i && (dissent_num_i == head_i);
    end
    survivors = live_i & ~decision.voteout;
  end

  always_comb begin
    if (decision.execute) begin
      // Every slice that stays live presented the op and agrees with the copy executed
      assert (survivors != '0);
      assert ((survivors & ~(decision.use_dissent ? with_dissent : with_entry)) == '0);

      // A strict majority of the live slices stays, or a probation bit settled two copies
      assert ((2 * ones(survivors) > ones(live_i)) ||
              ((ones(survivors) == 1) && ((survivors & probation_i) == '0) &&
               ((decision.voteout & probation_i) != '0)));
    end
  end

  // Each slice voted out carries skew when its copy is absent or its op is discarded, and
  // miscompare when its copy differs
  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (decision.voteout[s]) begin
        assert (decision.skew[s] == (decision.discard || !presented[s]));
      end
    end
    if (!decision.halt) begin
      assert ((decision.skew & ~decision.voteout) == '0);
      assert (decision.miscompare == ((decision.voteout & ~decision.skew) != '0));
    end else begin
      // A halt reports its cause: a miscompare when two copies were presented, and a skew
      // timeout alone when one copy stands for several live slices
      assert ((decision.skew != '0) || decision.miscompare);
      if (ones(presented) >= 2) begin
        assert (decision.miscompare);
      end
      if (ones(presented) == 1 && ones(live_i) >= 2 && presented == with_entry) begin
        assert (decision.skew != '0 && !decision.miscompare);
      end
    end
  end

endmodule
