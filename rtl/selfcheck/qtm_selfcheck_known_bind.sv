// Bind the self-check flag check

bind qtm_selfcheck qtm_known_checker #(
    .Width(NumFatal + 4)
) u_known_checker (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .signals({
        evt.evt.valid,
        fatal_i,
        halt_req_i,
        freeze_o,
        halt_o
    })
);
