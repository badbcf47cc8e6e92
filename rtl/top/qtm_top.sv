// Hub top level

module qtm_top
  import qtm_pkg::*;
  import qtm_pio_voter_pkg::VoterRails;
  import qtm_read_cmp_pkg::ReadCmpRails;
(
    input logic clk_i,
    input logic rst_ni,
    input logic s0_pio_awvalid,
    output logic s0_pio_awready,
    input logic [PioIdWidth-1:0] s0_pio_awid,
    input logic [PioAddrWidth-1:0] s0_pio_awaddr,
    input logic [7:0] s0_pio_awlen,
    input logic [2:0] s0_pio_awsize,
    input logic [1:0] s0_pio_awburst,
    input logic s0_pio_wvalid,
    output logic s0_pio_wready,
    input logic [PioDataWidth-1:0] s0_pio_wdata,
    input logic [PioStrbWidth-1:0] s0_pio_wstrb,
    input logic s0_pio_wlast,
    output logic s0_pio_bvalid,
    input logic s0_pio_bready,
    output logic [PioIdWidth-1:0] s0_pio_bid,
    output logic [1:0] s0_pio_bresp,
    input logic s0_pio_arvalid,
    output logic s0_pio_arready,
    input logic [PioIdWidth-1:0] s0_pio_arid,
    input logic [PioAddrWidth-1:0] s0_pio_araddr,
    input logic [7:0] s0_pio_arlen,
    input logic [2:0] s0_pio_arsize,
    input logic [1:0] s0_pio_arburst,
    output logic s0_pio_rvalid,
    input logic s0_pio_rready,
    output logic [PioIdWidth-1:0] s0_pio_rid,
    output logic [PioDataWidth-1:0] s0_pio_rdata,
    output logic [1:0] s0_pio_rresp,
    output logic s0_pio_rlast,
    output logic s0_mem_awvalid,
    input logic s0_mem_awready,
    output logic [MemIdWidth-1:0] s0_mem_awid,
    output logic [MemAddrWidth-1:0] s0_mem_awaddr,
    output logic [7:0] s0_mem_awlen,
    output logic [2:0] s0_mem_awsize,
    output logic [1:0] s0_mem_awburst,
    output logic s0_mem_wvalid,
    input logic s0_mem_wready,
    output logic [MemDataWidth-1:0] s0_mem_wdata,
    output logic [MemStrbWidth-1:0] s0_mem_wstrb,
    output logic s0_mem_wlast,
    input logic s0_mem_bvalid,
    output logic s0_mem_bready,
    input logic [MemIdWidth-1:0] s0_mem_bid,
    input logic [1:0] s0_mem_bresp,
    output logic s0_mem_arvalid,
    input logic s0_mem_arready,
    output logic [MemIdWidth-1:0] s0_mem_arid,
    output logic [MemAddrWidth-1:0] s0_mem_araddr,
    output logic [7:0] s0_mem_arlen,
    output logic [2:0] s0_mem_arsize,
    output logic [1:0] s0_mem_arburst,
    input logic s0_mem_rvalid,
    output logic s0_mem_rready,
    input logic [MemIdWidth-1:0] s0_mem_rid,
    input logic [MemDataWidth-1:0] s0_mem_rdata,
    input logic [1:0] s0_mem_rresp,
    input logic s0_mem_rlast,
    input logic s1_pio_awvalid,
    output logic s1_pio_awready,
    input logic [PioIdWidth-1:0] s1_pio_awid,
    input logic [PioAddrWidth-1:0] s1_pio_awaddr,
    input logic [7:0] s1_pio_awlen,
    input logic [2:0] s1_pio_awsize,
    input logic [1:0] s1_pio_awburst,
    input logic s1_pio_wvalid,
    output logic s1_pio_wready,
    input logic [PioDataWidth-1:0] s1_pio_wdata,
    input logic [PioStrbWidth-1:0] s1_pio_wstrb,
    input logic s1_pio_wlast,
    output logic s1_pio_bvalid,
    input logic s1_pio_bready,
    output logic [PioIdWidth-1:0] s1_pio_bid,
    output logic [1:0] s1_pio_bresp,
    input logic s1_pio_arvalid,
    output logic s1_pio_arready,
    input logic [PioIdWidth-1:0] s1_pio_arid,
    input logic [PioAddrWidth-1:0] s1_pio_araddr,
    input logic [7:0] s1_pio_arlen,
    input logic [2:0] s1_pio_arsize,
    input logic [1:0] s1_pio_arburst,
    output logic s1_pio_rvalid,
    input logic s1_pio_rready,
    output logic [PioIdWidth-1:0] s1_pio_rid,
    output logic [PioDataWidth-1:0] s1_pio_rdata,
    output logic [1:0] s1_pio_rresp,
    output logic s1_pio_rlast,
    output logic s1_mem_awvalid,
    input logic s1_mem_awready,
    output logic [MemIdWidth-1:0] s1_mem_awid,
    output logic [MemAddrWidth-1:0] s1_mem_awaddr,
    output logic [7:0] s1_mem_awlen,
    output logic [2:0] s1_mem_awsize,
    output logic [1:0] s1_mem_awburst,
    output logic s1_mem_wvalid,
    input logic s1_mem_wready,
    output logic [MemDataWidth-1:0] s1_mem_wdata,
    output logic [MemStrbWidth-1:0] s1_mem_wstrb,
    output logic s1_mem_wlast,
    input logic s1_mem_bvalid,
    output logic s1_mem_bready,
    input logic [MemIdWidth-1:0] s1_mem_bid,
    input logic [1:0] s1_mem_bresp,
    output logic s1_mem_arvalid,
    input logic s1_mem_arready,
    output logic [MemIdWidth-1:0] s1_mem_arid,
    output logic [MemAddrWidth-1:0] s1_mem_araddr,
    output logic [7:0] s1_mem_arlen,
    output logic [2:0] s1_mem_arsize,
    output logic [1:0] s1_mem_arburst,
    input logic s1_mem_rvalid,
    output logic s1_mem_rready,
    input logic [MemIdWidth-1:0] s1_mem_rid,
    input logic [MemDataWidth-1:0] s1_mem_rdata,
    input logic [1:0] s1_mem_rresp,
    input logic s1_mem_rlast,
    input logic s2_pio_awvalid,
    output logic s2_pio_awready,
    input logic [PioIdWidth-1:0] s2_pio_awid,
    input logic [PioAddrWidth-1:0] s2_pio_awaddr,
    input logic [7:0] s2_pio_awlen,
    input logic [2:0] s2_pio_awsize,
    input logic [1:0] s2_pio_awburst,
    input logic s2_pio_wvalid,
    output logic s2_pio_wready,
    input logic [PioDataWidth-1:0] s2_pio_wdata,
    input logic [PioStrbWidth-1:0] s2_pio_wstrb,
    input logic s2_pio_wlast,
    output logic s2_pio_bvalid,
    input logic s2_pio_bready,
    output logic [PioIdWidth-1:0] s2_pio_bid,
    output logic [1:0] s2_pio_bresp,
    input logic s2_pio_arvalid,
    output logic s2_pio_arready,
    input logic [PioIdWidth-1:0] s2_pio_arid,
    input logic [PioAddrWidth-1:0] s2_pio_araddr,
    input logic [7:0] s2_pio_arlen,
    input logic [2:0] s2_pio_arsize,
    input logic [1:0] s2_pio_arburst,
    output logic s2_pio_rvalid,
    input logic s2_pio_rready,
    output logic [PioIdWidth-1:0] s2_pio_rid,
    output logic [PioDataWidth-1:0] s2_pio_rdata,
    output logic [1:0] s2_pio_rresp,
    output logic s2_pio_rlast,
    output logic s2_mem_awvalid,
    input logic s2_mem_awready,
    output logic [MemIdWidth-1:0] s2_mem_awid,
    output logic [MemAddrWidth-1:0] s2_mem_awaddr,
    output logic [7:0] s2_mem_awlen,
    output logic [2:0] s2_mem_awsize,
    output logic [1:0] s2_mem_awburst,
    output logic s2_mem_wvalid,
    input logic s2_mem_wready,
    output logic [MemDataWidth-1:0] s2_mem_wdata,
    output logic [MemStrbWidth-1:0] s2_mem_wstrb,
    output logic s2_mem_wlast,
    input logic s2_mem_bvalid,
    output logic s2_mem_bready,
    input logic [MemIdWidth-1:0] s2_mem_bid,
    input logic [1:0] s2_mem_bresp,
    output logic s2_mem_arvalid,
    input logic s2_mem_arready,
    output logic [MemIdWidth-1:0] s2_mem_arid,
    output logic [MemAddrWidth-1:0] s2_mem_araddr,
    output logic [7:0] s2_mem_arlen,
    output logic [2:0] s2_mem_arsize,
    output logic [1:0] s2_mem_arburst,
    input logic s2_mem_rvalid,
    output logic s2_mem_rready,
    input logic [MemIdWidth-1:0] s2_mem_rid,
    input logic [MemDataWidth-1:0] s2_mem_rdata,
    input logic [1:0] s2_mem_rresp,
    input logic s2_mem_rlast,
    output logic f0_tx_tvalid,
    input logic f0_tx_tready,
    output logic [FabDataWidth-1:0] f0_tx_tdata,
    output logic [FabKeepWidth-1:0] f0_tx_tkeep,
    output logic f0_tx_tlast,
    input logic f0_rx_tvalid,
    output logic f0_rx_tready,
    input logic [FabDataWidth-1:0] f0_rx_tdata,
    input logic [FabKeepWidth-1:0] f0_rx_tkeep,
    input logic f0_rx_tlast,
    output logic f1_tx_tvalid,
    input logic f1_tx_tready,
    output logic [FabDataWidth-1:0] f1_tx_tdata,
    output logic [FabKeepWidth-1:0] f1_tx_tkeep,
    output logic f1_tx_tlast,
    input logic f1_rx_tvalid,
    output logic f1_rx_tready,
    input logic [FabDataWidth-1:0] f1_rx_tdata,
    input logic [FabKeepWidth-1:0] f1_rx_tkeep,
    input logic f1_rx_tlast,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [ApbAddrWidth-1:0] apb_paddr,
    input logic [ApbDataWidth-1:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    input logic [2:0] apb_pprot,
    output logic apb_pready,
    output logic [ApbDataWidth-1:0] apb_prdata,
    output logic apb_pslverr,
    output logic halt_o,
    output logic [NumSlices-1:0] irq_o
);

  localparam int unsigned NumEvents = 17;
  localparam int unsigned NumFatal = 17;
  localparam int unsigned VoterEvent = 3;
  localparam int unsigned OutputCheckRails = 2 * NumSlices + 5;
  localparam int unsigned NumRails = VoterRails + 5 + OutputCheckRails + ReadCmpRails;

  // Configuration and hub state
  cfg_t cfg;
  cfg_parity_t cfg_parity;
  logic halt;
  logic halt_b;
  logic freeze;
  logic [NumSlices-1:0] force_clear;

  qtm_member_if member ();
  qtm_member_ctl_if member_ctl ();

  // Slice side
  qtm_pio_op_if slice0_op ();
  qtm_pio_op_if slice1_op ();
  qtm_pio_op_if slice2_op ();
  qtm_rdval_if rdval0 ();
  qtm_rdval_if rdval1 ();
  qtm_rdval_if rdval2 ();
  qtm_memw_if memw0 ();
  qtm_memw_if memw1 ();
  qtm_memw_if memw2 ();
  qtm_memr_if memr0 ();
  qtm_memr_if memr1 ();
  qtm_memr_if memr2 ();
  qtm_slice_ctl_if slice0_ctl ();
  qtm_slice_ctl_if slice1_ctl ();
  qtm_slice_ctl_if slice2_ctl ();

  // Vote-out requests
  qtm_voteout_if voteout_slice0 ();
  qtm_voteout_if voteout_slice1 ();
  qtm_voteout_if voteout_slice2 ();
  qtm_voteout_if voteout_voter ();
  qtm_voteout_if voteout_voter_b ();
  logic [1:0] member_voter_rail;
  qtm_voteout_if voteout_cmp ();
  qtm_voteout_if voteout_repl ();
  qtm_voteout_if voteout_csr ();
  qtm_voteout_if voteout_join ();

  // Join signals
  logic [NumSlices-1:0] join_set;
  logic [NumSlices-1:0] join_live;
  logic [NumSlices-1:0] join_marker;
  logic [NumSlices-1:0] join_start;
  logic [NumSlices-1:0] join_started;
  logic [RingIndexWidth-1:0] join_ring_skip;
  logic join_hold;
  logic join_hold_b;
  logic voter_decided;
  pio_op_t voter_decided_op;
  logic voter_decided_b;
  logic voter_decided_parity;
  logic voter_phase;
  logic voter_phase_n;
  logic [1:0] join_rail;

  // Outbound path
  qtm_tx_req_if pio_req ();
  logic pio_req_valid_b;
  logic pio_req_parity;
  logic [1:0] node_pio_rail;
  logic pio_req_ready_b;
  logic pio_done_parity;
  logic local_ready_b;
  logic rdval_ready_b;

  // Codes of the voter's other outputs and the pairs of their checks
  logic local_valid_b;
  logic local_parity;
  logic [NumSlices-1:0] local_slice_parity;
  logic rdval_valid_b;
  logic rdval_parity;
  evt_t voter_evt_b;
  logic [NumSlices-1:0] op_ready_b;
  logic [NumSlices:0][1:0] csr_local_rails;
  logic [1:0] csr_voter_evt_rail;
  logic [1:0] rdv_voter_rail;
  logic [NumSlices-1:0][1:0] slice_ready_rails;
  logic [1:0][1:0] txq_rails;
  qtm_tx_req_if rsp_req ();
  qtm_txq_if txq0 ();
  qtm_txq_if txq1 ();
  logic [TxEntryWidth-1:0] txq0_entry;
  logic [TxEntryWidth-1:0] txq1_entry;
  qtm_node_upd_if node_upd0 ();
  qtm_node_upd_if node_upd1 ();
  qtm_node_upd_if node_upd_sw ();
  qtm_tx_handoff_if handoff_0to1 ();
  qtm_tx_handoff_if handoff_1to0 ();
  qtm_local_if local_regs ();
  qtm_rdrsp_if fail_node ();
  qtm_rdrsp_if fail_tx0 ();
  qtm_rdrsp_if fail_tx1 ();
  qtm_replay_if replay_tx0 ();
  qtm_replay_if replay_tx1 ();
  logic [NumPorts-1:0] rsp_room;

  // Inbound path
  qtm_rx_hdr_if rx_hdr0 ();
  qtm_rx_hdr_if rx_hdr1 ();
  qtm_rx_stage_if rx_stage0 ();
  qtm_rx_stage_if rx_stage1 ();
  qtm_ack_rx_if ack_rx0 ();
  qtm_ack_rx_if ack_rx1 ();
  qtm_ack_req_if ack_req0 ();
  qtm_ack_req_if ack_req1 ();
  qtm_acc_lookup_if acc_lookup ();
  qtm_acc_prog_if acc_prog ();
  qtm_inb_op_if acc_op ();
  qtm_inb_op_if rdval_op ();
  qtm_inb_op_if repl_op ();
  qtm_ring_if ring ();
  qtm_rdv_regs_if rdv_regs ();
  qtm_port_ctl_if port_ctl0 ();
  qtm_port_ctl_if port_ctl1 ();
  qtm_rdrsp_if fabric_rsp ();

  // Shared buffer
  qtm_buf_if buf_cmp0 ();
  qtm_buf_if buf_cmp1 ();
  qtm_buf_if buf_cmp2 ();
  qtm_buf_if buf_tx0 ();
  qtm_buf_if buf_tx1 ();
  qtm_buf_if buf_rx ();
  qtm_buf_if buf_repl ();
  qtm_slot_if slot_rx ();
  qtm_slot_if slot_acc ();
  qtm_slot_if slot_repl ();
  qtm_slot_if slot_tx0 ();
  qtm_slot_if slot_tx1 ();
  qtm_slot_if slot_cmp ();
  logic slot_short;

  // Remote reads between acceptance, replicator, comparator and transmitters
  qtm_rd_credit_if rd_credit0 ();
  qtm_rd_credit_if rd_credit1 ();
  qtm_rd_open_if rd_open ();
  qtm_inb_op_if refetch_op ();
  qtm_fetch_if fetch0 ();
  qtm_fetch_if fetch1 ();
  qtm_fetch_if fetch2 ();
  qtm_replay_if replay ();
  logic [NumNodes-1:0] node_bound;
  logic slot_lend;
  logic [SlotWidth-1:0] slot_lend_slot;
  logic slot_lend_back;

  // Events and checks
  qtm_evt_if evt_slice0 ();
  qtm_evt_if evt_slice1 ();
  qtm_evt_if evt_slice2 ();
  qtm_evt_if evt_voter ();
  qtm_evt_if evt_member ();
  qtm_evt_if evt_selfcheck ();
  qtm_evt_if evt_buf ();
  qtm_evt_if evt_table ();
  qtm_evt_if evt_accept ();
  qtm_evt_if evt_rx0 ();
  qtm_evt_if evt_rx1 ();
  qtm_evt_if evt_tx0 ();
  qtm_evt_if evt_tx1 ();
  qtm_evt_if evt_node ();
  qtm_evt_if evt_repl ();
  qtm_evt_if evt_rdv ();
  qtm_evt_if evt_cmp ();
  qtm_check_if check_slice0 ();
  qtm_check_if check_slice1 ();
  qtm_check_if check_slice2 ();
  qtm_check_if #(.Rails(VoterRails)) check_voter ();
  qtm_check_if check_member ();
  qtm_check_if check_buf ();
  qtm_check_if check_table ();
  qtm_check_if check_accept ();
  qtm_check_if check_rx0 ();
  qtm_check_if check_rx1 ();
  qtm_check_if check_tx0 ();
  qtm_check_if check_tx1 ();
  qtm_check_if check_node ();
  qtm_check_if check_repl ();
  qtm_check_if check_csr ();
  qtm_check_if check_rdv ();
  qtm_check_if #(.Rails(ReadCmpRails)) check_cmp ();

  evt_t [NumEvents-1:0] events;
  logic [NumFatal-1:0] fatal;
  logic [NumRails-1:0][1:0] rails;

  // Read comparator
  qtm_read_cmp u_read_cmp (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg),
      .halt_i(halt),
      .open(rd_open),
      .fetch0(fetch0),
      .fetch1(fetch1),
      .fetch2(fetch2),
      .memr0(memr0),
      .memr1(memr1),
      .memr2(memr2),
      .buf0(buf_cmp0),
      .buf1(buf_cmp1),
      .buf2(buf_cmp2),
      .slot(slot_cmp),
      .lend_o(slot_lend),
      .lend_slot_o(slot_lend_slot),
      .lend_back_i(slot_lend_back),
      .refetch(refetch_op),
      .rsp(rsp_req),
      .replay(replay),
      .member(member),
      .voteout(voteout_cmp),
      .evt(evt_cmp),
      .check(check_cmp)
  );

  // Replay requests of both transmitters
  qtm_tx_replay_arb u_replay_arb (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .tx0(replay_tx0),
      .tx1(replay_tx1),
      .cmp(replay)
  );

  // Register block
  qtm_csr #(
      .NumEvents (NumEvents),
      .VoterEvent(VoterEvent)
  ) u_csr (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_pready(apb_pready),
      .apb_prdata(apb_prdata),
      .apb_pslverr(apb_pslverr),
      .cfg_o(cfg),
      .cfg_parity_o(cfg_parity),
      .member_ctl(member_ctl),
      .member(member),
      .sw_voteout(voteout_csr),
      .join_set_o(join_set),
      .join_started_i(join_started),
      .slice0_ctl(slice0_ctl),
      .slice1_ctl(slice1_ctl),
      .slice2_ctl(slice2_ctl),
      .force_clear_o(force_clear),
      .acc_prog(acc_prog),
      .node_upd(node_upd_sw),
      .local_regs(local_regs),
      .local_ready_b_o(local_ready_b),
      .rdv_regs(rdv_regs),
      .local_valid_b_i(local_valid_b),
      .local_parity_i(local_parity),
      .local_slice_parity_i(local_slice_parity),
      .voter_evt_b_i(voter_evt_b),
      .phase_i(voter_phase),
      .phase_n_i(voter_phase_n),
      .local_rails_o(csr_local_rails),
      .voter_evt_rail_o(csr_voter_evt_rail),
      .port0_ctl(port_ctl0),
      .port1_ctl(port_ctl1),
      .evt_i(events),
      .halt_i(halt),
      .check(check_csr)
  );

  // Membership
  qtm_membership u_membership (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg),
      .ctl(member_ctl),
      .from_voter(voteout_voter),
      .from_voter_b(voteout_voter_b),
      .phase_i(voter_phase),
      .phase_n_i(voter_phase_n),
      .voter_rail_o(member_voter_rail),
      .from_cmp(voteout_cmp),
      .from_slice0(voteout_slice0),
      .from_slice1(voteout_slice1),
      .from_slice2(voteout_slice2),
      .from_repl(voteout_repl),
      .from_csr(voteout_csr),
      .from_join(voteout_join),
      .join_set_i(join_set),
      .join_live_i(join_live),
      .member(member),
      .evt(evt_member),
      .check(check_member)
  );

  // Slice port 0
  qtm_slice_port #(
      .SliceIndex(0)
  ) u_slice_port0 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg),
      .halt_i(halt),
      .force_clear_i(force_clear[0]),
      .join_marker_o(join_marker[0]),
      .pio_awvalid(s0_pio_awvalid),
      .pio_awready(s0_pio_awready),
      .pio_awid(s0_pio_awid),
      .pio_awaddr(s0_pio_awaddr),
      .pio_awlen(s0_pio_awlen),
      .pio_awsize(s0_pio_awsize),
      .pio_awburst(s0_pio_awburst),
      .pio_wvalid(s0_pio_wvalid),
      .pio_wready(s0_pio_wready),
      .pio_wdata(s0_pio_wdata),
      .pio_wstrb(s0_pio_wstrb),
      .pio_wlast(s0_pio_wlast),
      .pio_bvalid(s0_pio_bvalid),
      .pio_bready(s0_pio_bready),
      .pio_bid(s0_pio_bid),
      .pio_bresp(s0_pio_bresp),
      .pio_arvalid(s0_pio_arvalid),
      .pio_arready(s0_pio_arready),
      .pio_arid(s0_pio_arid),
      .pio_araddr(s0_pio_araddr),
      .pio_arlen(s0_pio_arlen),
      .pio_arsize(s0_pio_arsize),
      .pio_arburst(s0_pio_arburst),
      .pio_rvalid(s0_pio_rvalid),
      .pio_rready(s0_pio_rready),
      .pio_rid(s0_pio_rid),
      .pio_rdata(s0_pio_rdata),
      .pio_rresp(s0_pio_rresp),
      .pio_rlast(s0_pio_rlast),
      .mem_awvalid(s0_mem_awvalid),
      .mem_awready(s0_mem_awready),
      .mem_awid(s0_mem_awid),
      .mem_awaddr(s0_mem_awaddr),
      .mem_awlen(s0_mem_awlen),
      .mem_awsize(s0_mem_awsize),
      .mem_awburst(s0_mem_awburst),
      .mem_wvalid(s0_mem_wvalid),
      .mem_wready(s0_mem_wready),
      .mem_wdata(s0_mem_wdata),
      .mem_wstrb(s0_mem_wstrb),
      .mem_wlast(s0_mem_wlast),
      .mem_bvalid(s0_mem_bvalid),
      .mem_bready(s0_mem_bready),
      .mem_bid(s0_mem_bid),
      .mem_bresp(s0_mem_bresp),
      .mem_arvalid(s0_mem_arvalid),
      .mem_arready(s0_mem_arready),
      .mem_arid(s0_mem_arid),
      .mem_araddr(s0_mem_araddr),
      .mem_arlen(s0_mem_arlen),
      .mem_arsize(s0_mem_arsize),
      .mem_arburst(s0_mem_arburst),
      .mem_rvalid(s0_mem_rvalid),
      .mem_rready(s0_mem_rready),
      .mem_rid(s0_mem_rid),
      .mem_rdata(s0_mem_rdata),
      .mem_rresp(s0_mem_rresp),
      .mem_rlast(s0_mem_rlast),
      .op(slice0_op),
      .op_ready_b_i(op_ready_b[0]),
      .phase_i(voter_phase),
      .phase_n_i(voter_phase_n),
      .ready_rail_o(slice_ready_rails[0]),
      .rdval(rdval0),
      .memw(memw0),
      .memr(memr0),
      .member(member),
      .voteout(voteout_slice0),
      .ctl(slice0_ctl),
      .evt(evt_slice0),
      .check(check_slice0)
  );

  // Slice port 1
  qtm_slice_port #(
      .SliceIndex(1)
  ) u_slice_port1 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg),
      .halt_i(halt),
      .force_clear_i(force_clear[1]),
      .join_marker_o(join_marker[1]),
      .pio_awvalid(s1_pio_awvalid),
      .pio_awready(s1_pio_awready),
      .pio_awid(s1_pio_awid),
      .pio_awaddr(s1_pio_awaddr),
      .pio_awlen(s1_pio_awlen),
      .pio_awsize(s1_pio_awsize),
      .pio_awburst(s1_pio_awburst),
      .pio_wvalid(s1_pio_wvalid),
      .pio_wready(s1_pio_wready),
      .pio_wdata(s1_pio_wdata),
      .pio_wstrb(s1_pio_wstrb),
      .pio_wlast(s1_pio_wlast),
      .pio_bvalid(s1_pio_bvalid),
      .pio_bready(s1_pio_bready),
      .pio_bid(s1_pio_bid),
      .pio_bresp(s1_pio_bresp),
      .pio_arvalid(s1_pio_arvalid),
      .pio_arready(s1_pio_arready),
      .pio_arid(s1_pio_arid),
      .pio_araddr(s1_pio_araddr),
      .pio_arlen(s1_pio_arlen),
      .pio_arsize(s1_pio_arsize),
      .pio_arburst(s1_pio_arburst),
      .pio_rvalid(s1_pio_rvalid),
      .pio_rready(s1_pio_rready),
      .pio_rid(s1_pio_rid),
      .pio_rdata(s1_pio_rdata),
      .pio_rresp(s1_pio_rresp),
      .pio_rlast(s1_pio_rlast),
      .mem_awvalid(s1_mem_awvalid),
      .mem_awready(s1_mem_awready),
      .mem_awid(s1_mem_awid),
      .mem_awaddr(s1_mem_awaddr),
      .mem_awlen(s1_mem_awlen),
      .mem_awsize(s1_mem_awsize),
      .mem_awburst(s1_mem_awburst),
      .mem_wvalid(s1_mem_wvalid),
      .mem_wready(s1_mem_wready),
      .mem_wdata(s1_mem_wdata),
      .mem_wstrb(s1_mem_wstrb),
      .mem_wlast(s1_mem_wlast),
      .mem_bvalid(s1_mem_bvalid),
      .mem_bready(s1_mem_bready),
      .mem_bid(s1_mem_bid),
      .mem_bresp(s1_mem_bresp),
      .mem_arvalid(s1_mem_arvalid),
      .mem_arready(s1_mem_arready),
      .mem_arid(s1_mem_arid),
      .mem_araddr(s1_mem_araddr),
      .mem_arlen(s1_mem_arlen),
      .mem_arsize(s1_mem_arsize),
      .mem_arburst(s1_mem_arburst),
      .mem_rvalid(s1_mem_rvalid),
      .mem_rready(s1_mem_rready),
      .mem_rid(s1_mem_rid),
      .mem_rdata(s1_mem_rdata),
      .mem_rresp(s1_mem_rresp),
      .mem_rlast(s1_mem_rlast),
      .op(slice1_op),
      .op_ready_b_i(op_ready_b[1]),
      .phase_i(voter_phase),
      .phase_n_i(voter_phase_n),
      .ready_rail_o(slice_ready_rails[1]),
      .rdval(rdval1),
      .memw(memw1),
      .memr(memr1),
      .member(member),
      .voteout(voteout_slice1),
      .ctl(slice1_ctl),
      .evt(evt_slice1),
      .check(check_slice1)
  );

  // Slice port 2
  qtm_slice_port #(
      .SliceIndex(2)
  ) u_slice_port2 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg),
      .halt_i(halt),
      .force_clear_i(force_clear[2]),
      .join_marker_o(join_marker[2]),
      .pio_awvalid(s2_pio_awvalid),
      .pio_awready(s2_pio_awready),
      .pio_awid(s2_pio_awid),
      .pio_awaddr(s2_pio_awaddr),
      .pio_awlen(s2_pio_awlen),
      .pio_awsize(s2_pio_awsize),
      .pio_awburst(s2_pio_awburst),
      .pio_wvalid(s2_pio_wvalid),
      .pio_wready(s2_pio_wready),
      .pio_wdata(s2_pio_wdata),
      .pio_wstrb(s2_pio_wstrb),
      .pio_wlast(s2_pio_wlast),
      .pio_bvalid(s2_pio_bvalid),
      .pio_bready(s2_pio_bready),
      .pio_bid(s2_pio_bid),
      .pio_bresp(s2_pio_bresp),
      .pio_arvalid(s2_pio_arvalid),
      .pio_arready(s2_pio_arready),
      .pio_arid(s2_pio_arid),
      .pio_araddr(s2_pio_araddr),
      .pio_arlen(s2_pio_arlen),
      .pio_arsize(s2_pio_arsize),
      .pio_arburst(s2_pio_arburst),
      .pio_rvalid(s2_pio_rvalid),
      .pio_rready(s2_pio_rready),
      .pio_rid(s2_pio_rid),
      .pio_rdata(s2_pio_rdata),
      .pio_rresp(s2_pio_rresp),
      .pio_rlast(s2_pio_rlast),
      .mem_awvalid(s2_mem_awvalid),
      .mem_awready(s2_mem_awready),
      .mem_awid(s2_mem_awid),
      .mem_awaddr(s2_mem_awaddr),
      .mem_awlen(s2_mem_awlen),
      .mem_awsize(s2_mem_awsize),
      .mem_awburst(s2_mem_awburst),
      .mem_wvalid(s2_mem_wvalid),
      .mem_wready(s2_mem_wready),
      .mem_wdata(s2_mem_wdata),
      .mem_wstrb(s2_mem_wstrb),
      .mem_wlast(s2_mem_wlast),
      .mem_bvalid(s2_mem_bvalid),
      .mem_bready(s2_mem_bready),
      .mem_bid(s2_mem_bid),
      .mem_bresp(s2_mem_bresp),
      .mem_arvalid(s2_mem_arvalid),
      .mem_arready(s2_mem_arready),
      .mem_arid(s2_mem_arid),
      .mem_araddr(s2_mem_araddr),
      .mem_arlen(s2_mem_arlen),
      .mem_arsize(s2_mem_arsize),
      .mem_arburst(s2_mem_arburst),
      .mem_rvalid(s2_mem_rvalid),
      .mem_rready(s2_mem_rready),
      .mem_rid(s2_mem_rid),
      .mem_rdata(s2_mem_rdata),
      .mem_rresp(s2_mem_rresp),
      .mem_rlast(s2_mem_rlast),
      .op(slice2_op),
      .op_ready_b_i(op_ready_b[2]),
      .phase_i(voter_phase),
      .phase_n_i(voter_phase_n),
      .ready_rail_o(slice_ready_rails[2]),
      .rdval(rdval2),
      .memw(memw2),
      .memr(memr2),
      .member(member),
      .voteout(voteout_slice2),
      .ctl(slice2_ctl),
      .evt(evt_slice2),
      .check(check_slice2)
  );

  // Voter
  qtm_pio_voter u_pio_voter (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg),
      .cfg_parity_i(cfg_parity),
      .halt_i(halt),
      .halt_b_i(halt_b),
      .join_hold_i(join_hold),
      .join_hold_b_i(join_hold_b),
      .decided_o(voter_decided),
      .decided_op_o(voter_decided_op),
      .decided_b_o(voter_decided_b),
      .decided_parity_o(voter_decided_parity),
      .phase_o(voter_phase),
      .phase_n_o(voter_phase_n),
      .slice0_op(slice0_op),
      .slice1_op(slice1_op),
      .slice2_op(slice2_op),
      .tx_req(pio_req),
      .tx_valid_b_o(pio_req_valid_b),
      .tx_parity_o(pio_req_parity),
      .local_reg(local_regs),
      .local_valid_b_o(local_valid_b),
      .local_parity_o(local_parity),
      .local_slice_parity_o(local_slice_parity),
      .rdval_op(rdval_op),
      .rdval_valid_b_o(rdval_valid_b),
      .rdval_parity_o(rdval_parity),
      .fabric_rsp(fabric_rsp),
      .fail0(fail_tx0),
      .fail1(fail_tx1),
      .fail2(fail_node),
      .tx_ready_b_i(pio_req_ready_b),
      .tx_done_parity_i(pio_done_parity),
      .local_ready_b_i(local_ready_b),
      .rdval_ready_b_i(rdval_ready_b),
      .member(member),
      .voteout(voteout_voter),
      .voteout_b(voteout_voter_b),
      .evt(evt_voter),
      .evt_b_o(voter_evt_b),
      .op_ready_b_o(op_ready_b),
      .check(check_voter)
  );

  // Join commit and marker
  qtm_pio_join u_pio_join (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .skew_limit_i(cfg.skew_limit),
      .halt_i(halt),
      .decided_i(voter_decided),
      .decided_op_i(voter_decided_op),
      .decided_b_i(voter_decided_b),
      .decided_parity_i(voter_decided_parity),
      .phase_i(voter_phase),
      .phase_n_i(voter_phase_n),
      .decided_rail_o(join_rail),
      .marker_i(join_marker),
      .member(member),
      .hold_o(join_hold),
      .hold_b_o(join_hold_b),
      .join_live_o(join_live),
      .voteout(voteout_join)
  );

  // Destination table
  qtm_tx_node u_tx_node (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg),
      .halt_i(halt),
      .pio_req(pio_req),
      .pio_valid_b_i(pio_req_valid_b),
      .pio_parity_i(pio_req_parity),
      .phase_i(voter_phase),
      .phase_n_i(voter_phase_n),
      .pio_rail_o(node_pio_rail),
      .pio_ready_b_o(pio_req_ready_b),
      .pio_done_parity_o(pio_done_parity),
      .rsp_req(rsp_req),
      .txq0(txq0),
      .txq1(txq1),
      .txq0_entry_i(txq0_entry),
      .txq1_entry_i(txq1_entry),
      .rsp_room_i(rsp_room),
      .bound_o(node_bound),
      .upd0(node_upd0),
      .upd1(node_upd1),
      .sw_upd(node_upd_sw),
      .fail(fail_node),
      .evt(evt_node),
      .check(check_node)
  );

  // Transmitter 0
  qtm_fabric_tx #(
      .PortIndex(1'b0)
  ) u_fabric_tx0 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg),
      .freeze_i(freeze),
      .tx_tvalid(f0_tx_tvalid),
      .tx_tready(f0_tx_tready),
      .tx_tdata(f0_tx_tdata),
      .tx_tkeep(f0_tx_tkeep),
      .tx_tlast(f0_tx_tlast),
      .txq(txq0),
      .phase_i(voter_phase),
      .phase_n_i(voter_phase_n),
      .txq_rail_o(txq_rails[0]),
      .txq_entry_o(txq0_entry),
      .ack_req(ack_req0),
      .ack_in0(ack_rx0),
      .ack_in1(ack_rx1),
      .upd(node_upd0),
      .pio_fail(fail_tx0),
      .drain(buf_tx0),
      .slot(slot_tx0),
      .credit(rd_credit0),
      .replay(replay_tx0),
      .rsp_room_o(rsp_room[0]),
      .handoff_out(handoff_0to1),
      .handoff_in(handoff_1to0),
      .evt(evt_tx0),
      .port_ctl(port_ctl0),
      .check(check_tx0)
  );

  // Transmitter 1
  qtm_fabric_tx #(
      .PortIndex(1'b1)
  ) u_fabric_tx1 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg),
      .freeze_i(freeze),
      .tx_tvalid(f1_tx_tvalid),
      .tx_tready(f1_tx_tready),
      .tx_tdata(f1_tx_tdata),
      .tx_tkeep(f1_tx_tkeep),
      .tx_tlast(f1_tx_tlast),
      .txq(txq1),
      .phase_i(voter_phase),
      .phase_n_i(voter_phase_n),
      .txq_rail_o(txq_rails[1]),
      .txq_entry_o(txq1_entry),
      .ack_req(ack_req1),
      .ack_in0(ack_rx0),
      .ack_in1(ack_rx1),
      .upd(node_upd1),
      .pio_fail(fail_tx1),
      .drain(buf_tx1),
      .slot(slot_tx1),
      .credit(rd_credit1),
      .replay(replay_tx1),
      .rsp_room_o(rsp_room[1]),
      .handoff_out(handoff_1to0),
      .handoff_in(handoff_0to1),
      .evt(evt_tx1),
      .port_ctl(port_ctl1),
      .check(check_tx1)
  );

  // Receiver 0
  qtm_fabric_rx #(
      .PortIndex(1'b0)
  ) u_fabric_rx0 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg),
      .halt_i(halt),
      .rx_tvalid(f0_rx_tvalid),
      .rx_tready(f0_rx_tready),
      .rx_tdata(f0_rx_tdata),
      .rx_tkeep(f0_rx_tkeep),
      .rx_tlast(f0_rx_tlast),
      .hdr(rx_hdr0),
      .ack_out(ack_rx0),
      .stage(rx_stage0),
      .evt(evt_rx0),
      .check(check_rx0)
  );

  // Receiver 1
  qtm_fabric_rx #(
      .PortIndex(1'b1)
  ) u_fabric_rx1 (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg),
      .halt_i(halt),
      .rx_tvalid(f1_rx_tvalid),
      .rx_tready(f1_rx_tready),
      .rx_tdata(f1_rx_tdata),
      .rx_tkeep(f1_rx_tkeep),
      .rx_tlast(f1_rx_tlast),
      .hdr(rx_hdr1),
      .ack_out(ack_rx1),
      .stage(rx_stage1),
      .evt(evt_rx1),
      .check(check_rx1)
  );

  // Receive staging
  qtm_rx_stage u_rx_stage (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .stage0   (rx_stage0),
      .stage1   (rx_stage1),
      .buffer   (buf_rx),
      .slot     (slot_rx),
      .reclaim_i(slot_short)
  );

  // Acceptance
  qtm_rx_accept u_rx_accept (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg),
      .halt_i(halt),
      .bound_i(node_bound),
      .hdr0(rx_hdr0),
      .hdr1(rx_hdr1),
      .lookup(acc_lookup),
      .ack0(ack_req0),
      .ack1(ack_req1),
      .op(acc_op),
      .rsp(fabric_rsp),
      .slot(slot_acc),
      .credit0(rd_credit0),
      .credit1(rd_credit1),
      .rd_open(rd_open),
      .evt(evt_accept),
      .check(check_accept)
  );

  // Access table
  qtm_access_table u_access_table (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .prog(acc_prog),
      .lookup(acc_lookup),
      .evt(evt_table),
      .check(check_table)
  );

  // Shared buffer
  qtm_buf u_buf (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .halt_i(halt),
      .port_cmp0(buf_cmp0),
      .port_cmp1(buf_cmp1),
      .port_cmp2(buf_cmp2),
      .port_tx0(buf_tx0),
      .port_tx1(buf_tx1),
      .port_rx(buf_rx),
      .port_repl(buf_repl),
      .slot_rx(slot_rx),
      .slot_acc(slot_acc),
      .slot_repl(slot_repl),
      .slot_tx0(slot_tx0),
      .slot_tx1(slot_tx1),
      .slot_cmp(slot_cmp),
      .lend_i(slot_lend),
      .lend_slot_i(slot_lend_slot),
      .lend_back_o(slot_lend_back),
      .slot_short_o(slot_short),
      .evt(evt_buf),
      .check(check_buf)
  );

  // Rendezvous and interrupts
  qtm_rdv_irq u_rdv_irq (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg),
      .member(member),
      .regs(rdv_regs),
      .from_voter(rdval_op),
      .voter_ready_b_o(rdval_ready_b),
      .voter_valid_b_i(rdval_valid_b),
      .voter_parity_i(rdval_parity),
      .phase_i(voter_phase),
      .phase_n_i(voter_phase_n),
      .voter_rail_o(rdv_voter_rail),
      .from_accept(acc_op),
      .to_repl(repl_op),
      .ring(ring),
      .join_start_i(join_start),
      .join_ring_skip_i(join_ring_skip),
      .member_evt_i(evt_member.evt),
      .accept_evt_i(evt_accept.evt),
      .node_upd0(node_upd0),
      .node_upd1(node_upd1),
      .node_upd_sw(node_upd_sw),
      .irq_o(irq_o),
      .evt(evt_rdv),
      .check(check_rdv)
  );

  // Replicator
  qtm_replicator u_replicator (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(cfg),
      .halt_i(halt),
      .refetch_op(refetch_op),
      .acc_op(repl_op),
      .buf_port(buf_repl),
      .slot(slot_repl),
      .memw0(memw0),
      .memw1(memw1),
      .memw2(memw2),
      .rdval0(rdval0),
      .rdval1(rdval1),
      .rdval2(rdval2),
      .fetch0(fetch0),
      .fetch1(fetch1),
      .fetch2(fetch2),
      .ring(ring),
      .join_start_o(join_start),
      .join_ring_skip_o(join_ring_skip),
      .join_started_o(join_started),
      .member(member),
      .voteout(voteout_repl),
      .evt(evt_repl),
      .check(check_repl)
  );

  // Gather events
  assign events = {
    evt_cmp.evt,
    evt_rdv.evt,
    evt_repl.evt,
    evt_node.evt,
    evt_tx1.evt,
    evt_tx0.evt,
    evt_rx1.evt,
    evt_rx0.evt,
    evt_accept.evt,
    evt_table.evt,
    evt_buf.evt,
    evt_selfcheck.evt,
    evt_member.evt,
    evt_voter.evt,
    evt_slice2.evt,
    evt_slice1.evt,
    evt_slice0.evt
  };

  // Gather fatal checks
  assign fatal = {
    check_cmp.fatal,
    check_rdv.fatal,
    check_csr.fatal,
    check_repl.fatal,
    check_node.fatal,
    check_tx1.fatal,
    check_tx0.fatal,
    check_rx1.fatal,
    check_rx0.fatal,
    check_accept.fatal,
    check_table.fatal,
    check_buf.fatal,
    check_member.fatal,
    check_voter.fatal,
    check_slice2.fatal,
    check_slice1.fatal,
    check_slice0.fatal
  };

  // Mark the units that log their own event for every fatal flag they raise
  localparam logic [NumFatal-1:0] ReportedFatal = {
    1'b1,  // read comparator
    1'b1,  // rendezvous and interrupts
    1'b1,  // register block
    1'b1,  // replicator
    1'b1,  // destination table
    1'b0,  // transmitter 1
    1'b0,  // transmitter 0
    1'b0,  // receiver 1
    1'b0,  // receiver 0
    1'b0,  // acceptance
    1'b0,  // access table
    1'b1,  // shared buffer
    1'b0,  // membership
    1'b0,  // voter
    1'b1,  // slice port 2
    1'b1,  // slice port 1
    1'b1  // slice port 0
  };

  // Gather two-rail pairs of the duplicated logic
  assign rails = {
    txq_rails,
    slice_ready_rails,
    rdv_voter_rail,
    csr_voter_evt_rail,
    csr_local_rails,
    node_pio_rail,
    member_voter_rail,
    join_rail,
    check_cmp.rails,
    check_buf.rails,
    check_member.rails,
    check_voter.rails
  };

  // Self-check
  qtm_selfcheck #(
      .NumFatal(NumFatal),
      .NumRails(NumRails),
      .ReportedFatal(ReportedFatal)
  ) u_selfcheck (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .fatal_i(fatal),
      .rails_i(rails),
      .halt_req_i(member_ctl.halt_req),
      .freeze_o(freeze),
      .halt_o(halt),
      .halt_b_o(halt_b),
      .evt(evt_selfcheck)
  );

  assign halt_o = halt;

endmodule
