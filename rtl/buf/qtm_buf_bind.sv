// Bind the buffer port assertions

bind qtm_buf qtm_buf_checker #(
    .NumClients  (NumClients),
    .WriteClients(WriteClients)
) u_buf_checker (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .req_valid(req_valid),
    .req_ready(req_ready),
    .req_write(req_write),
    .req_addr (req_addr),
    .req_wdata(req_wdata),
    .req_wpar (req_wpar),
    .rsp_valid(rsp_valid)
);
