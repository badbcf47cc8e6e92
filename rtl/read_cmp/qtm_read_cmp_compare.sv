// Read comparator word comparison

(* keep_hierarchy = "yes" *)
module qtm_read_cmp_compare
  import qtm_pkg::*;
(
    input  logic [NumSlices-1:0][MemDataWidth-1:0] copy_i,
    input  logic [NumSlices-1:0][MemDataWidth-1:0] stored_i,
    output logic [NumSlices-1:0]                   match_o
);

  // Compare each slice's word with the stored word
  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      match_o[s] = (copy_i[s] == stored_i[s]);
    end
  end

endmodule
