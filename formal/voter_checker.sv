// Voter majority checks for the proof

module qtm_pio_voter_formal_checker
  import qtm_pkg::*;
  import qtm_pio_voter_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                [NumSlices-1:0] port_valid,
    input logic                [NumSlices-1:0] port_ready,
    input pio_op_t             [NumSlices-1:0] port_op,
    input logic                                execute,
    input pio_op_t                             executed_op,
    input op_num_t                             head,
    input logic                [NumSlices-1:0] live,
    input logic                [NumSlices-1:0] voteout,
    input logic                [NumSlices-1:0] probation
);

  localparam int unsigned Kept = 4;

  typedef logic [NumSlices-1:0] mask_t;

  // Agreement as the specification defines it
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

  function automatic int unsigned ones(input mask_t mask);
    return int'(mask[0]) + int'(mask[1]) + int'(mask[2]);
  endfunction

  // Keep each slice's first ops by their number
  pio_op_t copy_q[NumSlices][Kept];
  logic [2:0] count_q[NumSlices];

  for (genvar s = 0; s < NumSlices; s++) begin : g_copy
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        count_q[s] <= '0;
      end else if (port_valid[s] && port_ready[s] && (count_q[s] != 3'd7)) begin
        count_q[s] <= count_q[s] + 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (port_valid[s] && port_ready[s] && (count_q[s] < 3'(Kept))) begin
        copy_q[s][count_q[s][1:0]] <= port_op[s];
      end
    end
  end

  mask_t survivors;
  mask_t matched;

  assign survivors = live & ~voteout;

  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      matched[s] = (3'(head) < count_q[s]) && agree(copy_q[s][head[1:0]], executed_op);
    end
  end

  always_comb begin
    if (rst_ni && execute && (head < op_num_t'(Kept))) begin
      // Every slice that stays live presented this op and agrees with it
      assert (survivors != '0);
      assert ((survivors & ~matched) == '0);

      // The survivors are a strict majority of the live slices, unless the two-live rule
      // let a probation bit settle the vote
      assert ((2 * ones(survivors) > ones(live)) ||
              ((ones(survivors) == 1) && ((survivors & probation) == '0) &&
               ((voteout & probation) != '0)));
    end
  end

endmodule

bind qtm_pio_voter qtm_pio_voter_formal_checker u_formal (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .port_valid ({slice2_op.valid, slice1_op.valid, slice0_op.valid}),
    .port_ready ({slice2_op.ready, slice1_op.ready, slice0_op.ready}),
    .port_op    ({slice2_op.op, slice1_op.op, slice0_op.op}),
    .execute    (decided_o),
    .executed_op(decided_op_o),
    .head       (head_q),
    .live       (member.live),
    .voteout    (decision_a.voteout),
    .probation  (member.probation)
);
