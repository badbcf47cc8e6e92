// Staging merge assertions bound in

bind qtm_rx_stage qtm_rx_stage_checker u_checker (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_valid  (buffer.req_valid),
    .req_ready  (buffer.req_ready),
    .req_addr   (buffer.req_addr),
    .req_wdata  (buffer.req_wdata),
    .slot_take  (slot_take),
    .pre_valid  (pre_valid_q),
    .alloc_valid(slot.alloc_valid),
    .alloc_ready(slot.alloc_ready),
    .free_valid (free_valid),
    .free_ready (free_ready)
);
