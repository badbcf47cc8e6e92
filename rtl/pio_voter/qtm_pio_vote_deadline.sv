// PIO voter deadline comparison

(* keep_hierarchy = "yes" *)
module qtm_pio_vote_deadline
  import qtm_pkg::*;
  import qtm_pio_voter_pkg::*;
(
    input time_t now_i,
    input time_t deadline_i[VoterDepth],
    input op_num_t [NumSlices-1:0] done_i,
    output logic [NumSlices-1:0] passed_o
);

  localparam int unsigned IndexBits = $clog2(VoterDepth);

  // Time each slice's next op against the leader's deadline
  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      time_t late;
      late        = now_i - deadline_i[done_i[s][IndexBits-1:0]];
      passed_o[s] = !late[DeadlineSign];
    end
  end

endmodule
