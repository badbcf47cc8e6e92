// Bind the output copy assertions

bind qtm_copy_check qtm_copy_check_checker #(
    .Width(Width)
) u_copy_check_checker (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .check_enable(1'b1),
    .a_i         (a_i),
    .b_i         (b_i)
);
