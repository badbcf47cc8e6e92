// Acceptance sequence harness

module qtm_rx_accept_harness
  import qtm_pkg::*;
(
    input logic                        clk_i,
    input logic                        rst_ni,
    input cfg_t                        cfg_i,
    input logic                        halt_i,
    input logic     [    NumNodes-1:0] bound_i,
    input logic     [             1:0] hdr_valid_i,
    input pkt_hdr_t [             1:0] hdr_i,
    input logic     [             1:0] hdr_has_slot_i,
    input logic     [             1:0] hdr_data_i,
    input logic                        lookup_ready_i,
    input logic                        lookup_allowed_i,
    input logic                        lookup_parity_err_i,
    input logic     [MemAddrWidth-1:0] lookup_addr_i,
    input logic     [             1:0] ack_ready_i,
    input logic                        op_ready_i,
    input logic                        slot_valid_i,
    input logic     [   SlotWidth-1:0] slot_i,
    input logic     [             1:0] credit_avail_i
);

  qtm_rx_hdr_if hdr0 ();
  qtm_rx_hdr_if hdr1 ();
  qtm_acc_lookup_if lookup ();
  qtm_ack_req_if ack0 ();
  qtm_ack_req_if ack1 ();
  qtm_inb_op_if op ();
  qtm_rdrsp_if rsp ();
  qtm_slot_if slot ();
  qtm_rd_credit_if credit0 ();
  qtm_rd_credit_if credit1 ();
  qtm_rd_open_if rd_open ();
  qtm_evt_if evt ();
  qtm_check_if #(.Rails(1)) check ();

  // Drive the headers; only one payload bit is free to keep the model small
  assign hdr0.valid = hdr_valid_i[0];
  assign hdr0.hdr = hdr_i[0];
  assign hdr0.has_slot = hdr_has_slot_i[0];
  assign hdr0.slot = '0;
  assign hdr0.data = {127'd0, hdr_data_i[0]};
  assign hdr0.data_par = {15'd0, hdr_data_i[0]};
  assign hdr1.valid = hdr_valid_i[1];
  assign hdr1.hdr = hdr_i[1];
  assign hdr1.has_slot = hdr_has_slot_i[1];
  assign hdr1.slot = '0;
  assign hdr1.data = {127'd0, hdr_data_i[1]};
  assign hdr1.data_par = {15'd0, hdr_data_i[1]};

  // Answer the lookup and offer resources freely
  assign lookup.ready = lookup_ready_i;
  assign lookup.rsp_valid = 1'b1;
  assign lookup.rsp_allowed = lookup_allowed_i;
  assign lookup.rsp_parity_err = lookup_parity_err_i;
  assign lookup.rsp_window = '0;
  assign lookup.rsp_addr = lookup_addr_i;
  assign ack0.ready = ack_ready_i[0];
  assign ack1.ready = ack_ready_i[1];
  assign op.ready = op_ready_i;
  assign slot.alloc_valid = slot_valid_i;
  assign slot.alloc_slot = slot_i;
  assign credit0.avail = credit_avail_i[0];
  assign credit1.avail = credit_avail_i[1];

  qtm_rx_accept u_accept (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .cfg_i  (cfg_i),
      .halt_i (halt_i),
      .bound_i(bound_i),
      .hdr0   (hdr0),
      .hdr1   (hdr1),
      .lookup (lookup),
      .ack0   (ack0),
      .ack1   (ack1),
      .op     (op),
      .rsp    (rsp),
      .slot   (slot),
      .credit0(credit0),
      .credit1(credit1),
      .rd_open(rd_open),
      .evt    (evt),
      .check  (check)
  );

  // The sby script starts the proof after reset and the table sweep; stay out of reset
  always_comb begin
    assume (rst_ni);
  end

endmodule
