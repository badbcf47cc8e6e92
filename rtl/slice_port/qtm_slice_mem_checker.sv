// Slice memory manager assertions

module qtm_slice_mem_checker
  import qtm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    input logic block_i,
    input logic fence_i,
    input logic timers_on_i,
    input logic [TimerWidth-1:0] write_timeout_i,
    input logic write_expired_o,
    input logic mem_awvalid,
    input logic mem_awready,
    input logic [MemIdWidth-1:0] mem_awid,
    input logic [MemAddrWidth-1:0] mem_awaddr,
    input logic [7:0] mem_awlen,
    input logic mem_wvalid,
    input logic mem_wready,
    input logic [MemDataWidth-1:0] mem_wdata,
    input logic [MemStrbWidth-1:0] mem_wstrb,
    input logic mem_wlast,
    input logic mem_bvalid,
    input logic mem_bready,
    input logic mem_arvalid,
    input logic mem_arready,
    input logic [MemIdWidth-1:0] mem_arid,
    input logic [MemAddrWidth-1:0] mem_araddr,
    input logic [7:0] mem_arlen,
    input logic mem_rready,
    input logic memw_aw_ready_o,
    input logic memw_w_ready_o,
    input logic memw_b_valid_o,
    input logic memw_b_ready_i,
    input logic memr_ar_ready_o,
    input logic memr_r_valid_o,
    input logic memr_r_ready_i,
    input logic [6:0] writes_accepted_q,
    input logic [5:0] reads_accepted_q,
    input logic [5:0] reads_owed_q,
    input logic lenq_pop,
    input logic lenq_out_valid,
    input logic w_last_mismatch
);

  // A check that spans an edge also takes the sampled reset of that edge, because the disable
  // condition reads the current reset, which a one-cycle reset has already released there

  // Requests hold until taken
  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || block_i)
                   rst_ni && mem_awvalid && !mem_awready |=> mem_awvalid && $stable(
      {mem_awid, mem_awaddr, mem_awlen}
  ));
  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || block_i)
                   rst_ni && mem_wvalid && !mem_wready |=> mem_wvalid && $stable(
      {mem_wdata, mem_wstrb, mem_wlast}
  ));
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni || block_i)
                   rst_ni && mem_arvalid && !mem_arready |=> mem_arvalid && $stable(
      {mem_arid, mem_araddr, mem_arlen}
  ));

  // Fixed IDs
  a_awid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_awvalid |-> mem_awid == 0);
  a_arid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_arvalid |-> mem_arid == 1);

  // No transfer in reset or while the soft reset clears
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !memw_aw_ready_o && !memw_w_ready_o &&
                   !memr_ar_ready_o);
  a_quiet_blocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   block_i |-> !mem_awvalid && !mem_wvalid && !mem_arvalid && !mem_bready &&
                   !mem_rready && !memw_aw_ready_o && !memw_w_ready_o && !memr_ar_ready_o);

  // Responses are dropped once fenced
  a_drop_fenced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fence_i |-> !memw_b_valid_o && !memr_r_valid_o);

  // Upstream responses hold until taken
  a_up_b_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || block_i)
                   rst_ni && memw_b_valid_o && !memw_b_ready_i && !$past(
      fence_i
  ) |=> memw_b_valid_o || fence_i);
  a_up_r_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni || block_i)
                   rst_ni && memr_r_valid_o && !memr_r_ready_i |=> memr_r_valid_o || fence_i);

  // Outstanding limits
  a_reads_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reads_accepted_q <= 6'(MemReadsOutstanding));
  a_reads_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reads_owed_q <= reads_accepted_q);
  a_writes_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) writes_accepted_q <= 64);
  a_lenq_pop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lenq_pop |-> lenq_out_valid);
  a_wlast_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !w_last_mismatch);

  // Count cycles that a write waits on AW or W with no write handshake
  logic write_stalled;
  logic write_moved;
  logic [TimerWidth:0] stall_cycles_q;

  assign write_stalled = (mem_awvalid && !mem_awready) || (mem_wvalid && !mem_wready);
  assign write_moved = (mem_awvalid && mem_awready) || (mem_wvalid && mem_wready) ||
      (mem_bvalid && mem_bready);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i || !timers_on_i || !write_stalled || write_moved) begin
      stall_cycles_q <= '0;
    end else if (!(mem_bvalid && !mem_bready) && !stall_cycles_q[TimerWidth]) begin
      stall_cycles_q <= stall_cycles_q + 1'b1;
    end
  end

  // A slice that holds AW or W low for the write timeout times out
  a_write_stall_expires :
  assert property (@(posedge clk_i) disable iff (!rst_ni || clear_i)
                   rst_ni && timers_on_i && (write_timeout_i != '0) && write_stalled &&
                   (stall_cycles_q >= {1'b0, write_timeout_i}) |=> write_expired_o);

endmodule
