// Bind the checked output assertions

bind qtm_code_check qtm_code_check_checker #(
    .Width(Width)
) u_code_check_checker (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .check_enable(1'b1),
    .valid_i     (valid_i),
    .valid_b_i   (valid_b_i),
    .data_i      (data_i),
    .parity_i    (parity_i)
);
