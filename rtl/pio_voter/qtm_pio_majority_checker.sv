// Voter majority checks

module qtm_pio_majority_checker
  import qtm_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    check_enable,
    input logic                    enable_i,
    input logic                    halt_i,
    input logic    [NumSlices-1:0] port_valid,
    input logic    [NumSlices-1:0] port_ready,
    input pio_op_t [NumSlices-1:0] port_op,
    input logic                    execute,
    input pio_op_t                 executed_op,
    input logic    [NumSlices-1:0] live,
    input logic    [NumSlices-1:0] joining,
    input logic    [NumSlices-1:0] probation,
    input logic    [NumSlices-1:0] voteout_req,
    input logic                    voteout_halt
);

  localparam int unsigned Kept = 32;
  localparam int unsigned KeptWidth = $clog2(Kept);
  localparam logic [PioLocalWidth-1:0] RendezvousBase = 12'h100;

  typedef logic [NumSlices-1:0] mask_t;

  // Agree on the compared fields, never on the ID or unstrobed bytes
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic agree(input pio_op_t a, input pio_op_t b);
    logic [PioDataWidth-1:0] mask;
    logic same;
    logic rendezvous;
    same = (a.write == b.write) && (a.err == b.err) && (a.addr == b.addr) && (a.size == b.size);
    rendezvous = a.write && (a.addr[PioRegionLsb+:2] == PIO_REGION_LOCAL) &&
        (a.addr[PioLocalWidth-1:8] == RendezvousBase[PioLocalWidth-1:8]);
    if (a.write && !a.err) begin
      for (int unsigned i = 0; i < PioStrbWidth; i++) begin
        mask[8*i+:8] = {8{a.strb[i] && !rendezvous}};
      end
      same = same && (a.strb == b.strb) && (((a.data ^ b.data) & mask) == '0);
    end
    return same;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic int unsigned ones(input mask_t mask);
    return int'(mask[0]) + int'(mask[1]) + int'(mask[2]);
  endfunction

  // Follow the vote-outs that the voter requested and membership has not applied yet. The
  // voter stops counting such a slice at once, one cycle before its live bit falls.
  mask_t requested_q;
  mask_t requested;
  mask_t counted;

  assign requested = requested_q | voteout_req;
  assign counted   = live & ~requested;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      requested_q <= '0;
    end else begin
      requested_q <= requested & live;
    end
  end

  // Follow a slice made live by software, not by a join, until it leaves
  mask_t live_q;
  mask_t joining_q;
  mask_t tracked_q;
  mask_t take;

  assign take = port_valid & port_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      live_q <= '0;
      joining_q <= '0;
      tracked_q <= '0;
    end else begin
      live_q <= live;
      joining_q <= joining;
      for (int unsigned s = 0; s < NumSlices; s++) begin
        if (!counted[s] || !enable_i || halt_i) begin
          tracked_q[s] <= 1'b0;
        end else if (!live_q[s] && !joining_q[s] && !take[s]) begin
          tracked_q[s] <= 1'b1;
        end
      end
    end
  end

  // Keep each tracked slice's copies until the voter decides them
  pio_op_t copy_q[NumSlices][Kept];
  logic [KeptWidth:0] write_q[NumSlices];
  logic [KeptWidth:0] read_q[NumSlices];
  mask_t held;
  pio_op_t [NumSlices-1:0] front;

  for (genvar s = 0; s < NumSlices; s++) begin : g_copy
    assign held[s]  = tracked_q[s] && (write_q[s] != read_q[s]);
    assign front[s] = copy_q[s][read_q[s][KeptWidth-1:0]];

    always_ff @(posedge clk_i) begin
      if (!rst_ni || !tracked_q[s]) begin
        write_q[s] <= '0;
        read_q[s]  <= '0;
      end else begin
        if (take[s]) begin
          copy_q[s][write_q[s][KeptWidth-1:0]] <= port_op[s];
          write_q[s] <= write_q[s] + 1'b1;
        end
        if (execute && held[s]) begin
          read_q[s] <= read_q[s] + 1'b1;
        end
      end
    end
  end

  // Judge each executed op one cycle later, when its vote-outs show
  logic  exec_q;
  mask_t counted_q;
  mask_t tracked_exec_q;
  mask_t agreed_q;
  mask_t probation_q;
  mask_t survivors;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      exec_q <= 1'b0;
    end else begin
      exec_q <= execute && !halt_i;
    end
    counted_q <= counted;
    tracked_exec_q <= tracked_q & counted;
    probation_q <= probation;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      agreed_q[s] <= held[s] && agree(front[s], executed_op);
    end
  end

  assign survivors = counted_q & ~voteout_req;

  // Every tracked slice that stays live presented the op and agrees with it
  a_survivors_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !check_enable || halt_i || voteout_halt)
                   exec_q |-> (survivors != '0) && ((survivors & tracked_exec_q & ~agreed_q) == '0))
  else
    $error(
        "%m: op executed, survivors %b, tracked %b, agreeing %b",
        survivors,
        tracked_exec_q,
        agreed_q
    );

  // The survivors are a strict majority of the counted slices, or the one slice left by the
  // two-live rule, which voted out a slice with a probation bit
  a_majority :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !check_enable || halt_i || voteout_halt)
                   exec_q |-> (2 * ones(
      survivors
  ) > ones(
      counted_q
  )) || ((ones(
      survivors
  ) == 1) && ((survivors & probation_q) == '0) && ((voteout_req & probation_q) != '0)))
  else $error("%m: op executed by %b of %b live slices", survivors, counted_q);

endmodule
