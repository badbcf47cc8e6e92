// Bind the arbiter assertions

bind qtm_rr_arb qtm_rr_arb_checker #(
    .Num(Num)
) u_rr_arb_checker (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .req_i (req_i),
    .gnt_o (gnt_o)
);
