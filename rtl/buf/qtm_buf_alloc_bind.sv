// Bind the slot allocator assertions

bind qtm_buf_alloc qtm_buf_alloc_checker #(
    .NumAlloc(NumAlloc),
    .NumFree (NumFree),
    .OnDemand(OnDemand)
) u_buf_alloc_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .halt_i       (halt_i),
    .alloc_valid_o(alloc_valid_o),
    .alloc_ready_i(alloc_ready_i),
    .alloc_slot_o (alloc_slot_o),
    .free_valid_i (free_valid_i),
    .free_slot_i  (free_slot_i),
    .lend_i       (lend_i),
    .lend_slot_i  (lend_slot_i)
);
