// Bind the register slice assertions

bind qtm_reg_slice qtm_reg_slice_checker #(
    .Width(Width)
) u_reg_slice_checker (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data_o)
);
