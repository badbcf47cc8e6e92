// Register block assertions

module qtm_csr_checker
  import qtm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pready,
    input logic apb_pslverr,

    input logic enable_i,
    input logic live_we_i,
    input logic [NumSlices-1:0] live_i,
    input logic [NumSlices-1:0] joining_i,
    input logic [NumSlices-1:0] force_clear_i,
    input logic [NumSlices-1:0] soft_reset_req_i,
    input logic [NumSlices-1:0] soft_reset_done_i,

    input logic commit_i,
    input logic rd_req_i,
    input logic table_busy_i,

    input logic node_valid_i,
    input logic node_ready_i,
    input logic [NodeWidth+2:0] node_cmd_i,

    input logic local_req_valid_i,
    input logic local_req_ready_i,
    input logic local_rsp_valid_i
);

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // A check that spans an edge also takes the sampled reset of that edge, because the disable
  // condition reads the current reset, which a one-cycle reset has already released there

  // APB completion with one wait state
  assert property (apb_pready |-> apb_psel && apb_penable);
  assert property (apb_pslverr |-> apb_pready);
  assert property (rst_ni && $past(rst_ni) && $rose(apb_psel && apb_penable) |->
                  !apb_pready ##1 apb_pready);

  // Membership writes
  assert property (live_we_i |-> !enable_i);

  // Slice port commands
  for (genvar slice = 0; slice < NumSlices; slice++) begin : gen_slice
    assert property ($past(rst_ni) && force_clear_i[slice] |->
                    $past(!live_i[slice] && !joining_i[slice]));
    assert property (rst_ni && force_clear_i[slice] |=> !force_clear_i[slice]);
    assert property (rst_ni && soft_reset_req_i[slice] && !soft_reset_done_i[slice] |=>
                    soft_reset_req_i[slice]);
  end

  // Access table commands
  assert property (!(commit_i && rd_req_i));
  assert property ((commit_i || rd_req_i) |-> !table_busy_i);
  assert property (rst_ni && commit_i |=> !commit_i && !rd_req_i);
  assert property (rst_ni && rd_req_i |=> !rd_req_i && !commit_i);

  // Destination command handshake
  assert property (rst_ni && node_valid_i && !node_ready_i |=> node_valid_i && $stable(node_cmd_i));

  // Slice-visible registers answer in the next cycle
  assert property ($past(rst_ni) |->
                  local_rsp_valid_i == $past(local_req_valid_i && local_req_ready_i));

endmodule
