// Join alignment checker binding

bind qtm_pio_join qtm_pio_join_checker u_checker (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .joining  (member.joining),
    .commit_q (commit_q),
    .marker_q (marker_q),
    .hold     (hold_o),
    .join_live(join_live_o),
    .fail_req (voteout.req)
);
