// Bind the slice port handshake check

bind qtm_slice_port qtm_known_checker #(
    .Width(36)
) u_known_checker (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .signals({
        pio_awvalid,
        pio_awready,
        pio_wvalid,
        pio_wready,
        pio_bvalid,
        pio_bready,
        pio_arvalid,
        pio_arready,
        pio_rvalid,
        pio_rready,
        mem_awvalid,
        mem_awready,
        mem_wvalid,
        mem_wready,
        mem_bvalid,
        mem_bready,
        mem_arvalid,
        mem_arready,
        mem_rvalid,
        mem_rready,
        op.valid,
        op.ready,
        rdval.valid,
        rdval.ready,
        memw.aw_valid,
        memw.aw_ready,
        memw.w_valid,
        memw.w_ready,
        memw.b_valid,
        memw.b_ready,
        memr.ar_valid,
        memr.ar_ready,
        memr.r_valid,
        memr.r_ready,
        evt.evt.valid,
        check.fatal
    })
);
