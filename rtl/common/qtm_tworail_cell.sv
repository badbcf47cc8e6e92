// Two-rail checker cell

module qtm_tworail_cell (
    input  logic [1:0] a_i,
    input  logic [1:0] b_i,
    output logic [1:0] z_o
);

  // Combine two complementary pairs into one
  assign z_o[0] = (a_i[0] & b_i[0]) | (a_i[1] & b_i[1]);
  assign z_o[1] = (a_i[0] & b_i[1]) | (a_i[1] & b_i[0]);

endmodule
