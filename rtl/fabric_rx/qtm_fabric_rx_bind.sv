// Receiver assertions bound in

bind qtm_fabric_rx qtm_fabric_rx_checker #(
    .HdrDepth(HdrDepth)
) u_checker (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .rx_tvalid    (rx_tvalid),
    .rx_tready    (rx_tready),
    .rx_tdata     (rx_tdata),
    .rx_tlast     (rx_tlast),
    .hdr_valid    (hdr.valid),
    .hdr_ready    (hdr.ready),
    .hdr_hdr      (hdr.hdr),
    .hw_valid     (stage.hw_valid),
    .hw_ready     (stage.hw_ready),
    .hw_data      (stage.hw_data),
    .free_valid   (stage.free_valid),
    .free_ready   (stage.free_ready),
    .free_slot    (stage.free_slot),
    .crc_valid    (crc_valid),
    .rec_valid    (rec_valid),
    .hdr_push     (hdr_push),
    .hdr_room     (hdr_room),
    .reserved     (reserved_q),
    .head_pop     (head_pop),
    .head_has_slot(head.has_slot),
    .done_count   (done_count_q)
);
