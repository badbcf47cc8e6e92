// Replicator writer assertions

module qtm_repl_writer_checker
  import qtm_repl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic active_i,
    input logic [PtrWidth-1:0] aw_ptr_q,
    input logic aw_second_q,
    input logic [PtrWidth-1:0] w_ptr_q,
    input logic [$clog2(PlanDepth+1)-1:0] plan_count,
    input logic plan_valid,
    input logic w_is_rdval,
    input logic w_is_read
);

  // The plan queue holds exactly the begun writes from the data walker on
  a_plan_span :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !active_i)
                   PtrWidth'(aw_ptr_q + PtrWidth'(aw_second_q) - w_ptr_q) == PtrWidth'(plan_count));

  // Reads and read values go only once every earlier write has left the plan queue
  a_plan_empty_at_handover :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !active_i)
                   (w_is_rdval || w_is_read) |-> !plan_valid);

endmodule
