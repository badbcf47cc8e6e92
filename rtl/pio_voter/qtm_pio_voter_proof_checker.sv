// Voter majority checks

module qtm_pio_voter_proof_checker
  import qtm_pkg::*;
  import qtm_pio_voter_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic    [NumSlices-1:0] port_valid,
    input logic    [NumSlices-1:0] port_ready,
    input pio_op_t [NumSlices-1:0] port_op,
    input logic                    execute,
    input pio_op_t                 executed_op,
    input op_num_t                 head,
    input logic    [NumSlices-1:0] live,
    input logic    [NumSlices-1:0] joining,
    input logic    [NumSlices-1:0] voteout,
    input logic    [NumSlices-1:0] probation
);

  localparam int unsigned Kept = 1 << OpNumWidth;

  typedef logic [NumSlices-1:0] mask_t;

  // Agreement as the specification defines it, never on the ID
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic agree(input pio_op_t a, input pio_op_t b);
    logic [PioDataWidth-1:0] mask;
    logic same;
    same = (a.write == b.write) && (a.err == b.err) && (a.addr == b.addr) && (a.size == b.size);
    if (a.write && !a.err) begin
      mask = is_rendezvous_write(a) ? '0 : strobe_mask(a.strb);
      same = same && (a.strb == b.strb) && (((a.data ^ b.data) & mask) == '0);
    end
    return same;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int unsigned ones(input mask_t mask);
    return int'(mask[0]) + int'(mask[1]) + int'(mask[2]);
  endfunction

  // Keep every copy under its op number; the voter holds at most half the number space
  pio_op_t copy_q[NumSlices][Kept];
  op_num_t count_q[NumSlices];
  mask_t tracked_q;
  mask_t started_q;
  mask_t survivors;
  mask_t matched;

  for (genvar s = 0; s < NumSlices; s++) begin : g_copy
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        count_q[s] <= '0;
      end else if (port_valid[s] && port_ready[s]) begin
        count_q[s] <= count_q[s] + 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (port_valid[s] && port_ready[s]) begin
        copy_q[s][count_q[s]] <= port_op[s];
      end
    end

    // Follow a slice that is live before its first op, until it leaves or joins
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        tracked_q[s] <= 1'b0;
        started_q[s] <= 1'b0;
      end else begin
        if (port_valid[s] && port_ready[s]) begin
          started_q[s] <= 1'b1;
        end
        if (live[s] && !started_q[s] && !joining[s] && !(port_valid[s] && port_ready[s])) begin
          tracked_q[s] <= 1'b1;
        end
        if ((!live[s] && started_q[s]) || joining[s]) begin
          tracked_q[s] <= 1'b0;
        end
      end
    end

    assign matched[s] = ((count_q[s] - head) != '0) && (count_q[s] - head <= op_num_t'(Kept / 2))
        && agree(
        copy_q[s][head], executed_op
    );
  end

  assign survivors = live & ~voteout;

  // Every tracked slice that stays live presented this op and agrees with it
  a_survivors_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   execute |-> (survivors != '0) && ((survivors & tracked_q & ~matched) == '0))
  else $error("%m: op %0d executed against a live copy", head);

  // The survivors are a strict majority of the live slices, unless a probation bit settled
  // the two-live rule
  a_majority :
  assert property (@(posedge clk_i) disable iff (!rst_ni) execute |-> (2 * ones(
      survivors
  ) > ones(
      live
  )) || ((ones(
      survivors
  ) == 1) && ((survivors & probation) == '0) && ((voteout & probation) != '0)))
  else $error("%m: op %0d executed without a majority", head);

endmodule

bind qtm_pio_voter qtm_pio_voter_proof_checker u_proof_checker (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .port_valid ({slice2_op.valid, slice1_op.valid, slice0_op.valid}),
    .port_ready ({slice2_op.ready, slice1_op.ready, slice0_op.ready}),
    .port_op    ({slice2_op.op, slice1_op.op, slice0_op.op}),
    .execute    (decided_o),
    .executed_op(decided_op_o),
    .head       (head_q),
    .live       (member.live),
    .joining    (member.joining),
    .voteout    (decision_a.voteout),
    .probation  (member.probation)
);
