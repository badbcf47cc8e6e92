// Self-check checker binding

bind qtm_selfcheck qtm_selfcheck_checker #(
    .NumFatal(NumFatal),
    .NumRails(NumRails)
) u_checker (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .fatal_i   (fatal_i),
    .rails_i   (rails_i),
    .halt_req_i(halt_req_i),
    .freeze_o  (freeze_o),
    .halt_o    (halt_o)
);
