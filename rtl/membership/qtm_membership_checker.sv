// Membership assertions

module qtm_membership_checker
  import qtm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic enable,
    input logic allow_simplex,
    input logic live_we,
    input logic [NumSlices-1:0] request,
    input logic [NumSlices-1:0] live,
    input logic [NumSlices-1:0] joining,
    input logic [NumSlices-1:0] committed,
    input logic halt,
    input evt_t evt
);

  function automatic int count(input logic [NumSlices-1:0] mask);
    return $countones(mask);
  endfunction

  // The checks that span an edge also take the sampled reset of that edge, because the disable
  // condition reads the current reset, which a one-cycle reset has already released there

  // Live bits rise only by a software write while disabled or by a committed join
  a_live_rise :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) && (live & ~$past(
      live
  )) != '0 |-> $past(
      live_we && !enable
  ) || ((live & ~$past(
      live
  ) & ~$past(
      committed
  )) == '0));

  // Live bits fall only for a requested slice or a software write
  a_live_fall :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) && (~live & $past(
      live
  )) != '0 |-> $past(
      live_we && !enable
  ) || ((~live & $past(
      live
  ) & ~$past(
      request
  )) == '0));

  // A vote-out never breaks the policy
  a_policy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) && $past(
      enable
  ) && !$past(
      live_we
  ) && (live != $past(
      live
  )) |-> count(
      live
  ) >= (allow_simplex ? 1 : 2));

  a_halt_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && halt |=> halt);

  // One slice joins at a time, and a joining slice is never live
  a_one_join :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      joining
  ) && ((joining & live) == '0));

  a_one_slice_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      evt.valid |-> evt.code == EVT_VOTE_OUT && $onehot(
      evt.info[NumSlices-1:0]
  ));

endmodule
