// Register block

module qtm_csr
  import qtm_pkg::*;
  import qtm_reg_pkg::*;
#(
    parameter int unsigned NumEvents = 8,
    parameter int unsigned VoterEvent = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 subordinate
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [ApbAddrWidth-1:0] apb_paddr,
    input logic [ApbDataWidth-1:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    // Every access is served alike, so the protection type is unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic apb_pready,
    output logic [ApbDataWidth-1:0] apb_prdata,
    output logic apb_pslverr,

    // Configuration and membership
    output cfg_t cfg_o,
    output cfg_parity_t cfg_parity_o,
    qtm_member_ctl_if.ctl member_ctl,
    qtm_member_if.view member,
    qtm_voteout_if.src sw_voteout,
    output logic [NumSlices-1:0] join_set_o,
    input logic [NumSlices-1:0] join_started_i,

    // Slice ports
    qtm_slice_ctl_if.ctl slice0_ctl,
    qtm_slice_ctl_if.ctl slice1_ctl,
    qtm_slice_ctl_if.ctl slice2_ctl,
    output logic [NumSlices-1:0] force_clear_o,

    // Access table and destination table
    qtm_acc_prog_if.ctl acc_prog,
    qtm_node_upd_if.src node_upd,

    // Slice-visible registers, interrupt ring and rendezvous
    qtm_local_if.sub local_regs,
    output logic local_ready_b_o,
    qtm_rdv_regs_if.csr rdv_regs,

    // Codes of the voter's register access and event
    input logic local_valid_b_i,
    input logic local_parity_i,
    input logic [NumSlices-1:0] local_slice_parity_i,
    input evt_t voter_evt_b_i,
    input logic phase_i,
    input logic phase_n_i,
    output logic [NumSlices:0][1:0] local_rails_o,
    output logic [1:0] voter_evt_rail_o,

    // Fabric port state
    qtm_port_ctl_if.ctl port0_ctl,
    qtm_port_ctl_if.ctl port1_ctl,

    // Events, halt and checks
    input evt_t [NumEvents-1:0] evt_i,
    input logic halt_i,
    qtm_check_if.src check
);

  // Register group buses
  qtm_csr_bus_if cfg_bus ();
  qtm_csr_bus_if cmd_bus ();
  qtm_csr_bus_if acc_bus ();
  qtm_csr_bus_if evt_bus ();

  // APB decode
  qtm_csr_apb apb_i (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pready(apb_pready),
      .apb_prdata(apb_prdata),
      .apb_pslverr(apb_pslverr),
      .cfg_bus(cfg_bus),
      .cmd_bus(cmd_bus),
      .acc_bus(acc_bus),
      .evt_bus(evt_bus)
  );

  // Parity-protected configuration
  logic [ApbDataWidth-1:0] first_err_mask;
  qtm_evt_if cfg_evt ();

  qtm_csr_cfg cfg_i (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .bus(cfg_bus),
      .cfg_o(cfg_o),
      .cfg_parity_o(cfg_parity_o),
      .first_err_mask_o(first_err_mask),
      .rdv_regs(rdv_regs),
      .evt(cfg_evt),
      .check(check)
  );

  // Membership, slice, destination and port commands
  qtm_csr_cmd cmd_i (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .bus(cmd_bus),
      .enable_i(cfg_o.enable),
      .halt_i(halt_i),
      .member_ctl(member_ctl),
      .member(member),
      .sw_voteout(sw_voteout),
      .join_set_o(join_set_o),
      .join_started_i(join_started_i),
      .slice0_ctl(slice0_ctl),
      .slice1_ctl(slice1_ctl),
      .slice2_ctl(slice2_ctl),
      .force_clear_o(force_clear_o),
      .node_upd(node_upd),
      .port0_ctl(port0_ctl),
      .port1_ctl(port1_ctl)
  );

  // Access table staging
  qtm_csr_acc acc_i (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .bus(acc_bus),
      .acc_prog(acc_prog)
  );

  // Drop a voter event that its second copy does not match
  evt_t [NumEvents-1:0] evt_checked;
  logic voter_evt_agree;

  qtm_copy_check #(
      .Width($bits(evt_t))
  ) u_voter_evt_check (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .phase_i  (phase_i),
      .phase_n_i(phase_n_i),
      .a_i      (evt_i[VoterEvent]),
      .b_i      (voter_evt_b_i),
      .agree_o  (voter_evt_agree),
      .rail_o   (voter_evt_rail_o)
  );

  always_comb begin
    evt_checked = evt_i;
    evt_checked[VoterEvent].valid = evt_i[VoterEvent].valid && voter_evt_agree;
  end

  // Log the configuration parity report as source NumEvents, after the units
  evt_t [NumEvents:0] evt_logged;

  assign evt_logged = {cfg_evt.evt, evt_checked};

  // Event counters, first error and halt cause
  qtm_csr_evt_regs #(
      .NumEvents(NumEvents + 1)
  ) evt_regs_i (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .bus(evt_bus),
      .evt_i(evt_logged),
      .halt_i(halt_i),
      .member_halt_i(member_ctl.halt_req),
      .cfg_parity_err_i(check.fatal),
      .error_mask_i(first_err_mask)
  );

  // Slice-visible registers
  qtm_csr_local local_i (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .node_id_i(cfg_o.node_id),
      .live_i(member.live),
      .local_regs(local_regs),
      .req_ready_b_o(local_ready_b_o),
      .local_valid_b_i(local_valid_b_i),
      .local_parity_i(local_parity_i),
      .local_slice_parity_i(local_slice_parity_i),
      .phase_i(phase_i),
      .phase_n_i(phase_n_i),
      .local_rails_o(local_rails_o),
      .rdv_regs(rdv_regs)
  );

endmodule
