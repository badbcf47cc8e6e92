// Acceptance assertions

module qtm_rx_accept_checker
  import qtm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic hdr0_valid,
    input logic hdr0_ready,
    input logic hdr1_valid,
    input logic hdr1_ready,
    input logic sweep_done,
    input logic lookup_req,
    input logic lookup_ready,
    input logic lookup_rsp_valid,
    input logic judge_valid,
    input logic ack0_valid,
    input logic ack0_ready,
    input logic ack1_valid,
    input logic ack1_ready,
    input logic op_valid,
    input logic op_ready,
    input logic [9:0] op_len,
    input inb_kind_e op_kind,
    input logic slot_alloc_valid,
    input logic slot_alloc_ready,
    input logic credit0_avail,
    input logic credit0_take,
    input logic credit1_avail,
    input logic credit1_take,
    input logic rd_open_valid,
    input logic table_we,
    input logic w_valid,
    input logic [1:0] rails
);

  // One header a cycle, none during the sweep
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(hdr0_valid && hdr0_ready && hdr1_valid && hdr1_ready));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !sweep_done |-> !hdr0_ready && !hdr1_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_req |-> lookup_ready);

  // The lookup result meets its packet at the verdict stage
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_rsp_valid == judge_valid);

  // Requests are raised only with their resources ready
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack0_valid |-> ack0_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack1_valid |-> ack1_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ack0_valid && ack1_valid));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   op_valid |-> op_ready && (ack0_valid || ack1_valid) && (op_len != '0));

  // A read opens with its slot, one response entry and its op in the same cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit0_take |-> credit0_avail);
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit1_take |-> credit1_avail);
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_alloc_ready |-> slot_alloc_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_open_valid == (op_valid && (op_kind == INB_READ)));
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_open_valid == slot_alloc_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rd_open_valid == (credit0_take || credit1_take));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(credit0_take && credit1_take));

  // Two-rail output stays a code word
  assert property (@(posedge clk_i) disable iff (!rst_ni) (rails == 2'b01) || (rails == 2'b10));

  // State writes wait for the sweep
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_valid |-> sweep_done && table_we);

endmodule
