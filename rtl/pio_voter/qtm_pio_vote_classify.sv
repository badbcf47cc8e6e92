// PIO voter copy classification

(* keep_hierarchy = "yes" *)
module qtm_pio_vote_classify
  import qtm_pkg::*;
(
    input logic [NumSlices-1:0] follower_i,
    input logic [NumSlices-1:0] agree_entry_i,
    input logic [NumSlices-1:0] agree_dissent_i,
    input logic [NumSlices-1:0] dissent_here_i,
    input logic dissent_valid_i,
    output logic [NumSlices-1:0] agree_o,
    output logic [NumSlices-1:0] join_o,
    output logic [NumSlices-1:0] other_o,
    output logic [NumSlices-1:0] allocate_o
);

  logic allocate_taken;

  // Sort each compared copy, one new dissent per cycle
  always_comb begin
    agree_o        = '0;
    join_o         = '0;
    other_o        = '0;
    allocate_o     = '0;
    allocate_taken = 1'b0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (follower_i[s]) begin
        if (agree_entry_i[s]) begin
          agree_o[s] = 1'b1;
        end else if (dissent_here_i[s] && agree_dissent_i[s]) begin
          join_o[s] = 1'b1;
        end else if (dissent_valid_i) begin
          other_o[s] = 1'b1;
        end else if (!allocate_taken) begin
          allocate_o[s]  = 1'b1;
          allocate_taken = 1'b1;
        end
      end
    end
  end

endmodule
