// Bind the FIFO assertions

bind qtm_fifo qtm_fifo_checker #(
    .Depth(Depth)
) u_fifo_checker (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .clear_i    (clear_i),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready_o),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .count_o    (count_o)
);
