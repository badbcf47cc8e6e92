// Top-level testbench

`timescale 1ns / 1ps

module tb_top;
  import qtm_pkg::*;
  import qtm_env_pkg::*;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic halt_o;
  logic [NumSlices-1:0] irq_o;

  // 450 MHz
  always #1.111 clk_i = ~clk_i;

  qtm_tb_pio_if pio[NumSlices] (.clk_i(clk_i));
  qtm_tb_mem_if mem[NumSlices] (.clk_i(clk_i));
  qtm_tb_stream_if tx[NumPorts] (.clk_i(clk_i));
  qtm_tb_stream_if rx[NumPorts] (.clk_i(clk_i));
  qtm_tb_apb_if apb (.clk_i(clk_i));

  qtm_top dut (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .s0_pio_awvalid(pio[0].awvalid),
      .s0_pio_awready(pio[0].awready),
      .s0_pio_awid(pio[0].awid),
      .s0_pio_awaddr(pio[0].awaddr),
      .s0_pio_awlen(pio[0].awlen),
      .s0_pio_awsize(pio[0].awsize),
      .s0_pio_awburst(pio[0].awburst),
      .s0_pio_wvalid(pio[0].wvalid),
      .s0_pio_wready(pio[0].wready),
      .s0_pio_wdata(pio[0].wdata),
      .s0_pio_wstrb(pio[0].wstrb),
      .s0_pio_wlast(pio[0].wlast),
      .s0_pio_bvalid(pio[0].bvalid),
      .s0_pio_bready(pio[0].bready),
      .s0_pio_bid(pio[0].bid),
      .s0_pio_bresp(pio[0].bresp),
      .s0_pio_arvalid(pio[0].arvalid),
      .s0_pio_arready(pio[0].arready),
      .s0_pio_arid(pio[0].arid),
      .s0_pio_araddr(pio[0].araddr),
      .s0_pio_arlen(pio[0].arlen),
      .s0_pio_arsize(pio[0].arsize),
      .s0_pio_arburst(pio[0].arburst),
      .s0_pio_rvalid(pio[0].rvalid),
      .s0_pio_rready(pio[0].rready),
      .s0_pio_rid(pio[0].rid),
      .s0_pio_rdata(pio[0].rdata),
      .s0_pio_rresp(pio[0].rresp),
      .s0_pio_rlast(pio[0].rlast),
      .s0_mem_awvalid(mem[0].awvalid),
      .s0_mem_awready(mem[0].awready),
      .s0_mem_awid(mem[0].awid),
      .s0_mem_awaddr(mem[0].awaddr),
      .s0_mem_awlen(mem[0].awlen),
      .s0_mem_awsize(mem[0].awsize),
      .s0_mem_awburst(mem[0].awburst),
      .s0_mem_wvalid(mem[0].wvalid),
      .s0_mem_wready(mem[0].wready),
      .s0_mem_wdata(mem[0].wdata),
      .s0_mem_wstrb(mem[0].wstrb),
      .s0_mem_wlast(mem[0].wlast),
      .s0_mem_bvalid(mem[0].bvalid),
      .s0_mem_bready(mem[0].bready),
      .s0_mem_bid(mem[0].bid),
      .s0_mem_bresp(mem[0].bresp),
      .s0_mem_arvalid(mem[0].arvalid),
      .s0_mem_arready(mem[0].arready),
      .s0_mem_arid(mem[0].arid),
      .s0_mem_araddr(mem[0].araddr),
      .s0_mem_arlen(mem[0].arlen),
      .s0_mem_arsize(mem[0].arsize),
      .s0_mem_arburst(mem[0].arburst),
      .s0_mem_rvalid(mem[0].rvalid),
      .s0_mem_rready(mem[0].rready),
      .s0_mem_rid(mem[0].rid),
      .s0_mem_rdata(mem[0].rdata),
      .s0_mem_rresp(mem[0].rresp),
      .s0_mem_rlast(mem[0].rlast),
      .s1_pio_awvalid(pio[1].awvalid),
      .s1_pio_awready(pio[1].awready),
      .s1_pio_awid(pio[1].awid),
      .s1_pio_awaddr(pio[1].awaddr),
      .s1_pio_awlen(pio[1].awlen),
      .s1_pio_awsize(pio[1].awsize),
      .s1_pio_awburst(pio[1].awburst),
      .s1_pio_wvalid(pio[1].wvalid),
      .s1_pio_wready(pio[1].wready),
      .s1_pio_wdata(pio[1].wdata),
      .s1_pio_wstrb(pio[1].wstrb),
      .s1_pio_wlast(pio[1].wlast),
      .s1_pio_bvalid(pio[1].bvalid),
      .s1_pio_bready(pio[1].bready),
      .s1_pio_bid(pio[1].bid),
      .s1_pio_bresp(pio[1].bresp),
      .s1_pio_arvalid(pio[1].arvalid),
      .s1_pio_arready(pio[1].arready),
      .s1_pio_arid(pio[1].arid),
      .s1_pio_araddr(pio[1].araddr),
      .s1_pio_arlen(pio[1].arlen),
      .s1_pio_arsize(pio[1].arsize),
      .s1_pio_arburst(pio[1].arburst),
      .s1_pio_rvalid(pio[1].rvalid),
      .s1_pio_rready(pio[1].rready),
      .s1_pio_rid(pio[1].rid),
      .s1_pio_rdata(pio[1].rdata),
      .s1_pio_rresp(pio[1].rresp),
      .s1_pio_rlast(pio[1].rlast),
      .s1_mem_awvalid(mem[1].awvalid),
      .s1_mem_awready(mem[1].awready),
      .s1_mem_awid(mem[1].awid),
      .s1_mem_awaddr(mem[1].awaddr),
      .s1_mem_awlen(mem[1].awlen),
      .s1_mem_awsize(mem[1].awsize),
      .s1_mem_awburst(mem[1].awburst),
      .s1_mem_wvalid(mem[1].wvalid),
      .s1_mem_wready(mem[1].wready),
      .s1_mem_wdata(mem[1].wdata),
      .s1_mem_wstrb(mem[1].wstrb),
      .s1_mem_wlast(mem[1].wlast),
      .s1_mem_bvalid(mem[1].bvalid),
      .s1_mem_bready(mem[1].bready),
      .s1_mem_bid(mem[1].bid),
      .s1_mem_bresp(mem[1].bresp),
      .s1_mem_arvalid(mem[1].arvalid),
      .s1_mem_arready(mem[1].arready),
      .s1_mem_arid(mem[1].arid),
      .s1_mem_araddr(mem[1].araddr),
      .s1_mem_arlen(mem[1].arlen),
      .s1_mem_arsize(mem[1].arsize),
      .s1_mem_arburst(mem[1].arburst),
      .s1_mem_rvalid(mem[1].rvalid),
      .s1_mem_rready(mem[1].rready),
      .s1_mem_rid(mem[1].rid),
      .s1_mem_rdata(mem[1].rdata),
      .s1_mem_rresp(mem[1].rresp),
      .s1_mem_rlast(mem[1].rlast),
      .s2_pio_awvalid(pio[2].awvalid),
      .s2_pio_awready(pio[2].awready),
      .s2_pio_awid(pio[2].awid),
      .s2_pio_awaddr(pio[2].awaddr),
      .s2_pio_awlen(pio[2].awlen),
      .s2_pio_awsize(pio[2].awsize),
      .s2_pio_awburst(pio[2].awburst),
      .s2_pio_wvalid(pio[2].wvalid),
      .s2_pio_wready(pio[2].wready),
      .s2_pio_wdata(pio[2].wdata),
      .s2_pio_wstrb(pio[2].wstrb),
      .s2_pio_wlast(pio[2].wlast),
      .s2_pio_bvalid(pio[2].bvalid),
      .s2_pio_bready(pio[2].bready),
      .s2_pio_bid(pio[2].bid),
      .s2_pio_bresp(pio[2].bresp),
      .s2_pio_arvalid(pio[2].arvalid),
      .s2_pio_arready(pio[2].arready),
      .s2_pio_arid(pio[2].arid),
      .s2_pio_araddr(pio[2].araddr),
      .s2_pio_arlen(pio[2].arlen),
      .s2_pio_arsize(pio[2].arsize),
      .s2_pio_arburst(pio[2].arburst),
      .s2_pio_rvalid(pio[2].rvalid),
      .s2_pio_rready(pio[2].rready),
      .s2_pio_rid(pio[2].rid),
      .s2_pio_rdata(pio[2].rdata),
      .s2_pio_rresp(pio[2].rresp),
      .s2_pio_rlast(pio[2].rlast),
      .s2_mem_awvalid(mem[2].awvalid),
      .s2_mem_awready(mem[2].awready),
      .s2_mem_awid(mem[2].awid),
      .s2_mem_awaddr(mem[2].awaddr),
      .s2_mem_awlen(mem[2].awlen),
      .s2_mem_awsize(mem[2].awsize),
      .s2_mem_awburst(mem[2].awburst),
      .s2_mem_wvalid(mem[2].wvalid),
      .s2_mem_wready(mem[2].wready),
      .s2_mem_wdata(mem[2].wdata),
      .s2_mem_wstrb(mem[2].wstrb),
      .s2_mem_wlast(mem[2].wlast),
      .s2_mem_bvalid(mem[2].bvalid),
      .s2_mem_bready(mem[2].bready),
      .s2_mem_bid(mem[2].bid),
      .s2_mem_bresp(mem[2].bresp),
      .s2_mem_arvalid(mem[2].arvalid),
      .s2_mem_arready(mem[2].arready),
      .s2_mem_arid(mem[2].arid),
      .s2_mem_araddr(mem[2].araddr),
      .s2_mem_arlen(mem[2].arlen),
      .s2_mem_arsize(mem[2].arsize),
      .s2_mem_arburst(mem[2].arburst),
      .s2_mem_rvalid(mem[2].rvalid),
      .s2_mem_rready(mem[2].rready),
      .s2_mem_rid(mem[2].rid),
      .s2_mem_rdata(mem[2].rdata),
      .s2_mem_rresp(mem[2].rresp),
      .s2_mem_rlast(mem[2].rlast),
      .f0_tx_tvalid(tx[0].tvalid),
      .f0_tx_tready(tx[0].tready),
      .f0_tx_tdata(tx[0].tdata),
      .f0_tx_tkeep(tx[0].tkeep),
      .f0_tx_tlast(tx[0].tlast),
      .f0_rx_tvalid(rx[0].tvalid),
      .f0_rx_tready(rx[0].tready),
      .f0_rx_tdata(rx[0].tdata),
      .f0_rx_tkeep(rx[0].tkeep),
      .f0_rx_tlast(rx[0].tlast),
      .f1_tx_tvalid(tx[1].tvalid),
      .f1_tx_tready(tx[1].tready),
      .f1_tx_tdata(tx[1].tdata),
      .f1_tx_tkeep(tx[1].tkeep),
      .f1_tx_tlast(tx[1].tlast),
      .f1_rx_tvalid(rx[1].tvalid),
      .f1_rx_tready(rx[1].tready),
      .f1_rx_tdata(rx[1].tdata),
      .f1_rx_tkeep(rx[1].tkeep),
      .f1_rx_tlast(rx[1].tlast),
      .apb_psel(apb.psel),
      .apb_penable(apb.penable),
      .apb_pwrite(apb.pwrite),
      .apb_paddr(apb.paddr),
      .apb_pwdata(apb.pwdata),
      .apb_pstrb(apb.pstrb),
      .apb_pprot(apb.pprot),
      .apb_pready(apb.pready),
      .apb_prdata(apb.prdata),
      .apb_pslverr(apb.pslverr),
      .halt_o(halt_o),
      .irq_o(irq_o)
  );

  // Mirror clock count, reset and halt into the environment
  always @(posedge clk_i) cycle <= cycle + 1;
  always_comb rst_n = rst_ni;
  always_comb halt = halt_o;
  always @(posedge clk_i) if (halt_o && halt_cycle < 0) halt_cycle <= cycle;

  // No port accepts a transfer while the hub is in reset, from the first cycle of the reset on.
  // The power-up interval ahead of the first clock edge, where the design holds its random or
  // unknown start state, is checked only with +power_up_quiet.
  logic clocked = 1'b0;
  bit power_up_quiet;
  initial power_up_quiet = $test$plusargs("power_up_quiet");
  always @(posedge clk_i) clocked <= 1'b1;
  wire reset_checked = !rst_ni && (clocked || power_up_quiet);

  for (genvar s = 0; s < NumSlices; s++) begin : g_reset_quiet_slice
    a_pio_quiet :
    assert property (@(posedge clk_i) reset_checked |->
        !(pio[s].awready || pio[s].wready || pio[s].arready || pio[s].bvalid || pio[s].rvalid))
    else $error("slice %0d PIO port active in reset", s);
    a_mem_quiet :
    assert property (@(posedge clk_i) reset_checked |->
        !(mem[s].awvalid || mem[s].wvalid || mem[s].arvalid || mem[s].bready || mem[s].rready))
    else $error("slice %0d memory port active in reset", s);
  end
  for (genvar f = 0; f < NumPorts; f++) begin : g_reset_quiet_port
    a_fabric_quiet :
    assert property (@(posedge clk_i) reset_checked |-> !(tx[f].tvalid || rx[f].tready))
    else $error("fabric port %0d active in reset", f);
  end
  a_status_quiet :
  assert property (@(posedge clk_i) reset_checked |-> !(halt_o || irq_o != 0 || apb.pready))
  else $error("halt, interrupt or APB active in reset");

  // Control outputs are known once the hub is out of reset
  for (genvar s = 0; s < NumSlices; s++) begin : g_known_slice
    a_pio_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !$isunknown({pio[s].awready, pio[s].wready, pio[s].arready, pio[s].bvalid, pio[s].rvalid}))
    else $error("slice %0d PIO ready or valid unknown", s);
    a_mem_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !$isunknown({mem[s].awvalid, mem[s].wvalid, mem[s].arvalid, mem[s].bready, mem[s].rready}))
    else $error("slice %0d memory valid or ready unknown", s);
  end
  for (genvar f = 0; f < NumPorts; f++) begin : g_known_port
    a_fabric_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({tx[f].tvalid, rx[f].tready}))
    else $error("fabric port %0d tvalid or tready unknown", f);
  end
  a_status_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !$isunknown({halt_o, irq_o, apb.pready, apb.pslverr}))
  else $error("halt, interrupt, pready or pslverr unknown");

  // An interrupt output is high only for a live or joining slice, and only after that slice has
  // completed a ring entry since reset
  for (genvar s = 0; s < NumSlices; s++) begin : g_irq
    a_irq_member :
    assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o[s] |->
        $past(dut.member.live[s] || dut.member.joining[s]))
    else $error("irq_o[%0d] high for a slice that is neither live nor joining", s);
    // A slice that starts to join may already hold entries it completed before it left
    a_irq_after_entry :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(irq_o[s]) |->
        $past(dut.ring.done[s], 2) || $past(dut.ring.done[s], 3) ||
        ($past(dut.member.joining[s], 1) && !$past(dut.member.joining[s], 4)))
    else $error("irq_o[%0d] rose without a completed ring entry", s);
  end

  // Halt freezes both transmitters within two cycles
  a_halt_freeze :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (halt_o && $past(halt_o) && $past(halt_o, 2)) |->
      (!tx[0].tvalid && !tx[1].tvalid))
  else $error("transmit still valid two cycles after halt");

  `include "tb_top_tests.svh"

  // Feed BUSY of DEST_CMD to the APB agent, which then knows the cycle the hub takes each command
  always @(posedge clk_i) if (env != null) env.apb.dest_busy(rst_ni, dut.u_csr.cmd_i.dest_busy_q);
endmodule
