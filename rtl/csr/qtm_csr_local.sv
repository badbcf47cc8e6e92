// Slice-visible hub registers

module qtm_csr_local
  import qtm_pkg::*;
  import qtm_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [NodeWidth-1:0] node_id_i,
    input logic [NumSlices-1:0] live_i,

    qtm_local_if.sub local_regs,
    output logic req_ready_b_o,
    input logic local_valid_b_i,
    input logic local_parity_i,
    input logic [NumSlices-1:0] local_slice_parity_i,
    input logic phase_i,
    input logic phase_n_i,
    output logic [NumSlices:0][1:0] local_rails_o,
    qtm_rdv_regs_if.csr rdv_regs
);

  localparam int unsigned WordLsb = $clog2(LocWordBytes);
  localparam int unsigned WordWidth = PioLocalWidth - WordLsb;

  typedef logic [WordWidth-1:0] word_t;

  localparam word_t HubIdWord = word_t'(LocRegHubId >> WordLsb);
  localparam word_t ScratchWord = word_t'(LocRegScratch >> WordLsb);
  localparam word_t JoinWord = word_t'(LocRegJoin >> WordLsb);
  localparam word_t RingConsumerWord = word_t'(LocRegRingConsumer >> WordLsb);
  localparam word_t RingProducerWord = word_t'(LocRegRingProducer >> WordLsb);
  localparam word_t ProposalLast = word_t'(LocRegRendezvous >> WordLsb) + word_t'(LocRendezvousWords) - 1;
  localparam word_t RendezvousFirst = word_t'(LocRegRendezvous >> WordLsb);
  localparam word_t RendezvousLast = word_t'((LocRegRendezvous + LocRendezvousBytes) >> WordLsb) - 1;

  logic ready_q;
  logic ready_b_q;
  logic local_valid;
  logic [NumSlices:0] code_valid;
  logic accept;
  word_t word;
  logic [PioDataWidth-1:0] byte_mask;
  logic [PioDataWidth-1:0] hub_id;
  logic [PioDataWidth-1:0] scratch_q;
  logic [PioDataWidth-1:0] read_data;
  logic read_err;

  // Accept one request a cycle once out of reset
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // The offset's byte lane comes from the strobes, so the low address bits are not used
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_request;
  assign unused_request = ^local_regs.req_addr[WordLsb-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // Hold a rendezvous write while the last round waits for its reflection, because the
  // reflection reads the registers it would change
  logic proposal_hit;
  logic proposal_hold;

  assign word = local_regs.req_addr[PioLocalWidth-1:WordLsb];
  assign proposal_hit = word >= RendezvousFirst && word <= ProposalLast;
  assign proposal_hold = local_regs.req_write && proposal_hit && rdv_regs.round_busy;
  assign local_regs.req_ready = ready_q && !proposal_hold && local_valid;
  assign accept = local_valid && local_regs.req_ready;

  // Check the voter's access before it is applied, and hold it on a bad code
  qtm_code_check #(
      .Width(1 + PioLocalWidth + PioDataWidth + PioStrbWidth)
  ) u_access_check (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .phase_i  (phase_i),
      .phase_n_i(phase_n_i),
      .valid_i  (local_regs.req_valid),
      .valid_b_i(local_valid_b_i),
      .data_i   ({local_regs.req_write, local_regs.req_addr, local_regs.req_wdata,
                  local_regs.req_strb}),
      .parity_i (local_parity_i),
      .valid_o  (code_valid[NumSlices]),
      .rail_o   (local_rails_o[NumSlices])
  );

  for (genvar s = 0; s < NumSlices; s++) begin : g_slice_check
    qtm_code_check #(
        .Width(PioDataWidth)
    ) u_slice_check (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .phase_i  (phase_i),
        .phase_n_i(phase_n_i),
        .valid_i  (local_regs.req_valid),
        .valid_b_i(local_valid_b_i),
        .data_i   (local_regs.req_slice_wdata[s]),
        .parity_i (local_slice_parity_i[s]),
        .valid_o  (code_valid[s]),
        .rail_o   (local_rails_o[s])
    );
  end

  assign local_valid = &code_valid;

  // Build the voter's second ready line from a register and a compare of its
  // own, so that a fault in one copy or on one line shows as two readies
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ready_b_q <= 1'b0;
    end else begin
      ready_b_q <= 1'b1;
    end
  end

  assign req_ready_b_o = ready_b_q && local_valid && !(local_regs.req_write &&
      rdv_regs.round_busy && (word >= RendezvousFirst) && (word <= ProposalLast));

  always_comb begin
    for (int unsigned lane = 0; lane < PioStrbWidth; lane++) begin
      byte_mask[8*lane+:8] = {8{local_regs.req_strb[lane]}};
    end
  end

  // Build the ID word
  always_comb begin
    hub_id = '0;
    hub_id[LocHubIdIdLsb+:LocHubIdIdWidth] = IdValue;
    hub_id[LocHubIdNodeLsb+:LocHubIdNodeWidth] = node_id_i;
    hub_id[LocHubIdLiveLsb+:LocHubIdLiveWidth] = live_i;
  end

  // Check a consumer index write against the producer index
  typedef logic [LocRingIndexWidth-1:0] index_t;
  index_t consumer_new;
  logic   consumer_beyond;

  assign consumer_new = (rdv_regs.consumer & ~index_t'(byte_mask)) |
      (index_t'(local_regs.req_wdata) & index_t'(byte_mask));
  assign consumer_beyond = (consumer_new - rdv_regs.consumer) > (rdv_regs.producer - rdv_regs.consumer);

  // Decode the offset
  always_comb begin
    read_data = '0;
    read_err  = 1'b0;
    if (word == HubIdWord) begin
      read_data = hub_id;
      read_err  = local_regs.req_write;
    end else if (word == ScratchWord) begin
      read_data = scratch_q;
    end else if (word == JoinWord) begin
      read_data = '0;
    end else if (word == RingConsumerWord) begin
      read_data[LocRingIndexLsb+:LocRingIndexWidth] = rdv_regs.consumer;
      read_err = local_regs.req_write && consumer_beyond;
    end else if (word == RingProducerWord) begin
      read_data[LocRingIndexLsb+:LocRingIndexWidth] = rdv_regs.producer;
      read_err = local_regs.req_write;
    end else if (word >= RendezvousFirst && word <= RendezvousLast) begin
      read_data = '0;
    end else begin
      read_err = 1'b1;
    end
  end

  // Write the scratch register
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      scratch_q <= '0;
    end else if (accept && local_regs.req_write && word == ScratchWord) begin
      scratch_q <= (scratch_q & ~byte_mask) | (local_regs.req_wdata & byte_mask);
    end
  end

  // Pass ring and rendezvous writes on
  assign rdv_regs.consumer_we = accept && local_regs.req_write && word == RingConsumerWord &&
      !consumer_beyond;
  assign rdv_regs.consumer_wdata = consumer_new;
  assign rdv_regs.proposal_we = accept && local_regs.req_write && proposal_hit;
  assign rdv_regs.proposal_word = 2'(word - RendezvousFirst);
  assign rdv_regs.proposal_strb = local_regs.req_strb;
  assign rdv_regs.proposal_wdata = local_regs.req_slice_wdata;

  // Respond one cycle later
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      local_regs.rsp_valid <= 1'b0;
      local_regs.rsp_rdata <= '0;
      local_regs.rsp_err   <= 1'b0;
    end else begin
      local_regs.rsp_valid <= accept;
      if (accept) begin
        local_regs.rsp_rdata <= local_regs.req_write ? '0 : read_data;
        local_regs.rsp_err   <= read_err;
      end
    end
  end

endmodule
