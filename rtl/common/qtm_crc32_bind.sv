// Bind the CRC engine assertions

bind qtm_crc32 qtm_crc32_checker #(
    .Latency(Latency)
) u_crc32_checker (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(valid_i),
    .first_i(first_i),
    .last_i (last_i),
    .keep_i (keep_i),
    .valid_o(valid_o),
    .gap_o  (gap_o)
);
