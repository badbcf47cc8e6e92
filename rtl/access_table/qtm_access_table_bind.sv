// Access table assertions bound in

bind qtm_access_table qtm_access_table_checker u_checker (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .commit      (prog.commit),
    .busy        (prog.busy),
    .rd_req      (prog.rd_req),
    .read_pending(read_pending_q),
    .lookup_req  (lookup.req_valid),
    .lookup_ready(lookup.ready),
    .lookup_fire (lookup_fire),
    .commit_fire (commit_fire),
    .rsp_valid   (rsp_valid_q),
    .sweep_done  (sweep_done_q)
);
