// PIO voter testbench

module tb_pio_voter;
  import qtm_pkg::*;
  import qtm_pio_voter_pkg::*;

  localparam longint Watchdog = 4_000_000;
  localparam int DoneDelay = 2;
  localparam int LocalDelay = 2;

  typedef struct {
    pio_op_t op;
    longint at;
    logic bad_parity;
  } item_t;

  typedef struct {
    tx_req_t req;
    longint  at;
  } tx_rec_t;

  typedef struct {
    logic [NumSlices-1:0] mask;
    vo_reason_e [NumSlices-1:0] reason;
    longint at;
  } vo_rec_t;

  typedef struct {
    logic write;
    logic [PioLocalWidth-1:0] addr;
    logic [PioDataWidth-1:0] wdata;
    logic [NumSlices-1:0][PioDataWidth-1:0] slice_wdata;
    logic [PioStrbWidth-1:0] strb;
  } local_rec_t;

  typedef struct {
    inb_op_t op;
    longint  at;
  } rdval_rec_t;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  longint cycle;
  int errors;

  // Interfaces and the unit
  qtm_pio_op_if slice_if[NumSlices] ();
  qtm_tx_req_if tx ();
  qtm_local_if local_if ();
  qtm_inb_op_if rdval ();
  qtm_rdrsp_if fabric_rsp ();
  qtm_rdrsp_if fail0 ();
  qtm_rdrsp_if fail1 ();
  qtm_rdrsp_if fail2 ();
  qtm_member_if member ();
  qtm_voteout_if voteout ();
  qtm_voteout_if voteout_b ();
  qtm_evt_if evt ();
  qtm_check_if #(.Rails(VoterRails)) check ();

  logic halt_in;
  logic halt_in_force;
  cfg_parity_t cfg_parity;
  cfg_parity_t cfg_parity_flip;

  // Give the stored parity of the fields, inverted where a fault case asks
  assign cfg_parity.ctrl = ^{cfg.enable, cfg.allow_simplex} ^ cfg_parity_flip.ctrl;
  assign cfg_parity.skew_limit = ^cfg.skew_limit ^ cfg_parity_flip.skew_limit;
  assign cfg_parity.pio_read_timeout = ^cfg.pio_read_timeout ^ cfg_parity_flip.pio_read_timeout;

  // Second lines of the halt and the join hold, which the fault cases force
  logic halt_in_b;
  logic join_hold_a;
  logic join_hold_b;

  assign halt_in_b   = halt_in;
  assign join_hold_a = 1'b0;
  assign join_hold_b = 1'b0;

  // Second ready lines, and the parity of the responses, failures and
  // allocation results, which the fault cases break
  logic tx_ready_b;
  logic local_ready_b;
  logic rdval_ready_b;
  logic done_parity;
  logic done_parity_flip;
  logic [3:0] rsp_parity_flip;

  assign tx_ready_b = tx.ready;
  assign local_ready_b = local_if.req_ready;
  assign rdval_ready_b = rdval.ready;
  assign done_parity = ^{tx.done_seq, tx.done_tag} ^ done_parity_flip;
  assign fabric_rsp.parity = ^{
    fabric_rsp.node,
    fabric_rsp.seq,
    fabric_rsp.tag,
    fabric_rsp.len,
    fabric_rsp.data,
    fabric_rsp.err
  } ^ rsp_parity_flip[0];
  assign fail0.parity = ^{fail0.seq, fail0.tag} ^ rsp_parity_flip[1];
  assign fail1.parity = ^{fail1.seq, fail1.tag} ^ rsp_parity_flip[2];
  assign fail2.parity = ^{fail2.seq, fail2.tag} ^ rsp_parity_flip[3];

  // Decided op with its code, as the join logic takes it
  logic decided;
  pio_op_t decided_op;
  logic decided_b;
  logic decided_parity;
  logic voter_phase;
  logic voter_phase_n;
  logic decided_taken;
  logic decided_dropped;
  logic voteout_dropped;
  logic [1:0] decided_rail;
  logic voteout_agree;
  logic [1:0] voteout_rail;

  // Packet request with its code, as the destination table takes it
  logic tx_valid_b;
  logic tx_parity;
  logic tx_taken;
  logic tx_dropped;
  logic tx_ready_q;
  logic [1:0] tx_rail;

  // Register access, read value, event and op readies with their codes, as
  // the register block, the rendezvous unit and the slice ports take them
  localparam int unsigned LocalCodeWidth = 1 + PioLocalWidth + PioDataWidth + PioStrbWidth;
  localparam int unsigned OutputRails = 2 * NumSlices + 3;

  logic local_valid_b;
  logic local_parity;
  logic [NumSlices-1:0] local_slice_parity;
  logic [NumSlices:0] local_code_valid;
  logic local_taken;
  logic rdval_valid_b;
  logic rdval_parity;
  logic rdval_taken;
  evt_t evt_b;
  logic evt_agree;
  logic [NumSlices-1:0] op_ready_b;
  logic [NumSlices-1:0] op_ready_agree;
  logic [OutputRails-1:0][1:0] output_rails;

  qtm_pio_voter u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .cfg_i     (cfg),
      .cfg_parity_i(cfg_parity),
      .halt_i    (halt_in),
      .halt_b_i  (halt_in_b),
      .join_hold_i(join_hold_a),
      .join_hold_b_i(join_hold_b),
      .decided_o(decided),
      .decided_op_o(decided_op),
      .decided_b_o(decided_b),
      .decided_parity_o(decided_parity),
      .phase_o(voter_phase),
      .phase_n_o(voter_phase_n),
      .slice0_op (slice_if[0]),
      .slice1_op (slice_if[1]),
      .slice2_op (slice_if[2]),
      .tx_req    (tx),
      .tx_valid_b_o(tx_valid_b),
      .tx_parity_o(tx_parity),
      .local_reg (local_if),
      .local_valid_b_o(local_valid_b),
      .local_parity_o(local_parity),
      .local_slice_parity_o(local_slice_parity),
      .rdval_op  (rdval),
      .rdval_valid_b_o(rdval_valid_b),
      .rdval_parity_o(rdval_parity),
      .fabric_rsp(fabric_rsp),
      .fail0     (fail0),
      .fail1     (fail1),
      .fail2     (fail2),
      .tx_ready_b_i(tx_ready_b),
      .tx_done_parity_i(done_parity),
      .local_ready_b_i(local_ready_b),
      .rdval_ready_b_i(rdval_ready_b),
      .member    (member),
      .voteout   (voteout),
      .voteout_b (voteout_b),
      .evt       (evt),
      .evt_b_o   (evt_b),
      .op_ready_b_o(op_ready_b),
      .check     (check)
  );

  // Check the decided op as the join logic does
  qtm_code_check #(
      .Width($bits(pio_op_t))
  ) u_decided_check (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .phase_i  (voter_phase),
      .phase_n_i(voter_phase_n),
      .valid_i  (decided),
      .valid_b_i(decided_b),
      .data_i   (decided_op),
      .parity_i (decided_parity),
      .valid_o  (decided_taken),
      .rail_o   (decided_rail)
  );

  // Compare the vote-out with its second copy as membership does
  qtm_copy_check #(
      .Width(NumSlices + NumSlices * $bits(vo_reason_e) + 1)
  ) u_voteout_check (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .phase_i  (voter_phase),
      .phase_n_i(voter_phase_n),
      .a_i      ({voteout.req, voteout.reason, voteout.halt}),
      .b_i      ({voteout_b.req, voteout_b.reason, voteout_b.halt}),
      .agree_o  (voteout_agree),
      .rail_o   (voteout_rail)
  );

  // Check the packet request as the destination table does, which raises
  // its ready only for a request that passes
  qtm_code_check #(
      .Width($bits(tx_req_t))
  ) u_tx_check (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .phase_i  (voter_phase),
      .phase_n_i(voter_phase_n),
      .valid_i  (tx.valid),
      .valid_b_i(tx_valid_b),
      .data_i   (tx.req),
      .parity_i (tx_parity),
      .valid_o  (tx_taken),
      .rail_o   (tx_rail)
  );

  assign tx.ready = tx_ready_q && tx_taken;

  // Check the register access as the register block does
  qtm_code_check #(
      .Width(LocalCodeWidth)
  ) u_local_check (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .phase_i  (voter_phase),
      .phase_n_i(voter_phase_n),
      .valid_i  (local_if.req_valid),
      .valid_b_i(local_valid_b),
      .data_i   ({local_if.req_write, local_if.req_addr, local_if.req_wdata, local_if.req_strb}),
      .parity_i (local_parity),
      .valid_o  (local_code_valid[NumSlices]),
      .rail_o   (output_rails[NumSlices])
  );

  for (genvar s = 0; s < NumSlices; s++) begin : g_local_check
    qtm_code_check #(
        .Width(PioDataWidth)
    ) u_check (
        .clk_i    (clk),
        .rst_ni   (rst_n),
        .phase_i  (voter_phase),
        .phase_n_i(voter_phase_n),
        .valid_i  (local_if.req_valid),
        .valid_b_i(local_valid_b),
        .data_i   (local_if.req_slice_wdata[s]),
        .parity_i (local_slice_parity[s]),
        .valid_o  (local_code_valid[s]),
        .rail_o   (output_rails[s])
    );
  end

  assign local_taken = &local_code_valid;

  // Check the read value as the rendezvous unit does
  inb_op_t rdval_entry;

  assign rdval_entry = rdval.op;

  qtm_code_check #(
      .Width($bits(rdval_entry.data) + 1 + LenWidth)
  ) u_rdval_check (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .phase_i  (voter_phase),
      .phase_n_i(voter_phase_n),
      .valid_i  (rdval.valid),
      .valid_b_i(rdval_valid_b),
      .data_i   ({rdval_entry.data, rdval_entry.err, rdval_entry.len}),
      .parity_i (rdval_parity),
      .valid_o  (rdval_taken),
      .rail_o   (output_rails[NumSlices+1])
  );

  // Compare the event with its second copy as the register block does
  qtm_copy_check #(
      .Width($bits(evt_t))
  ) u_evt_check (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .phase_i  (voter_phase),
      .phase_n_i(voter_phase_n),
      .a_i      (evt.evt),
      .b_i      (evt_b),
      .agree_o  (evt_agree),
      .rail_o   (output_rails[NumSlices+2])
  );

  // Compare each op ready with its second copy as the slice ports do
  for (genvar s = 0; s < NumSlices; s++) begin : g_ready_check
    qtm_copy_check #(
        .Width(1)
    ) u_check (
        .clk_i    (clk),
        .rst_ni   (rst_n),
        .phase_i  (voter_phase),
        .phase_n_i(voter_phase_n),
        .a_i      (slice_if[s].ready),
        .b_i      (op_ready_b[s]),
        .agree_o  (op_ready_agree[s]),
        .rail_o   (output_rails[NumSlices+3+s])
    );
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $error("cycle watchdog expired");
      $display("TEST FAILED tb_pio_voter");
      $finish;
    end
  end

  task automatic fail(input string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endtask

  // Slice models
  item_t slice_queue[NumSlices][$];
  logic [NumSlices-1:0] drive_valid;
  pio_op_t drive_op[NumSlices];
  logic [NumSlices-1:0] drive_bad_parity;
  logic [NumSlices-1:0] slice_ready;
  longint first_valid[NumSlices];

  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    assign slice_if[s].valid  = drive_valid[s];
    assign slice_if[s].valid_b = drive_valid[s];
    assign slice_if[s].op     = drive_op[s];
    assign slice_if[s].parity = (^drive_op[s]) ^ drive_bad_parity[s];
    assign slice_ready[s]     = slice_if[s].ready && op_ready_agree[s];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      drive_valid <= '0;
    end else begin
      for (int s = 0; s < NumSlices; s++) begin
        logic busy;
        busy = drive_valid[s];
        if (drive_valid[s] && slice_ready[s]) begin
          void'(slice_queue[s].pop_front());
          busy = 1'b0;
        end
        if (!busy) begin
          if (slice_queue[s].size() > 0 && slice_queue[s][0].at <= cycle + 1) begin
            drive_valid[s]      <= 1'b1;
            drive_op[s]         <= slice_queue[s][0].op;
            drive_bad_parity[s] <= slice_queue[s][0].bad_parity;
            first_valid[s]      <= cycle + 1;
          end else begin
            drive_valid[s] <= 1'b0;
          end
        end
      end
    end
  end

  // Nothing is taken while in reset
  always @(posedge clk) begin
    if (!rst_n && (slice_ready != '0 || tx.valid || rdval.valid || local_if.req_valid)) begin
      fail("a port is active in reset");
    end
  end

  // Transmit side model
  tx_rec_t tx_log[$];
  longint done_due[$];
  pkt_type_e done_type[$];
  logic [SeqWidth-1:0] next_seq;
  logic tx_ready_random;
  logic [NodeWidth-1:0] done_dst[$];
  logic [FabAddrWidth-1:0] done_addr[$];
  logic [LenWidth-1:0] done_len[$];
  logic auto_respond;
  logic done_suppress;
  longint auto_due[$];
  logic [NodeWidth-1:0] auto_node[$];
  logic [SeqWidth-1:0] auto_seq[$];
  logic [FabAddrWidth-1:0] auto_addr[$];
  logic [LenWidth-1:0] auto_len[$];
  logic [SeqWidth-1:0] read_seq;
  logic [TagWidth-1:0] read_tag;
  logic read_allocated;

  always @(posedge clk) begin
    if (!rst_n) begin
      tx_ready_q <= 1'b0;
    end else begin
      tx_ready_q <= tx_ready_random ? ($urandom_range(0, 3) != 0) : 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tx.done_valid <= 1'b0;
      done_due.delete();
      done_type.delete();
      done_dst.delete();
      done_addr.delete();
      done_len.delete();
      auto_due.delete();
      auto_node.delete();
      auto_seq.delete();
      auto_addr.delete();
      auto_len.delete();
      next_seq       <= 16'h1230;
      read_allocated <= 1'b0;
    end else begin
      tx.done_valid <= 1'b0;
      if (tx.valid && tx.ready) begin
        tx_log.push_back('{req: tx.req, at: cycle});
        done_due.push_back(cycle + DoneDelay);
        done_type.push_back(tx.req.ptype);
        done_dst.push_back(tx.req.dst);
        done_addr.push_back(tx.req.addr);
        done_len.push_back(tx.req.len);
      end
      if (done_due.size() > 0 && done_due[0] <= cycle + 1 && !done_suppress) begin
        void'(done_due.pop_front());
        tx.done_valid <= 1'b1;
        tx.done_seq   <= next_seq;
        tx.done_tag   <= TagWidth'(next_seq[4:0]);
        next_seq      <= next_seq + 1;
        if (done_type.pop_front() == PKT_READ_REQ) begin
          read_seq       <= next_seq;
          read_tag       <= TagWidth'(next_seq[4:0]);
          read_allocated <= 1'b1;
          if (auto_respond) begin
            auto_due.push_back(cycle + $urandom_range(4, 30));
            auto_node.push_back(done_dst[0]);
            auto_seq.push_back(next_seq);
            auto_addr.push_back(done_addr[0]);
            auto_len.push_back(done_len[0]);
          end
        end
        void'(done_dst.pop_front());
        void'(done_addr.pop_front());
        void'(done_len.pop_front());
      end
    end
  end

  // Answer reads by themselves in the random programs
  always @(posedge clk) begin
    if (auto_respond) begin
      fabric_rsp.valid <= 1'b0;
      if (auto_due.size() > 0 && auto_due[0] <= cycle + 1) begin
        logic [FabAddrWidth-1:0] address;
        logic [SeqWidth-1:0] sequence_number;
        void'(auto_due.pop_front());
        address = auto_addr.pop_front();
        sequence_number = auto_seq.pop_front();
        fabric_rsp.valid <= 1'b1;
        fabric_rsp.node  <= auto_node.pop_front();
        fabric_rsp.seq   <= sequence_number;
        fabric_rsp.tag   <= TagWidth'(sequence_number[4:0]);
        fabric_rsp.len   <= auto_len.pop_front();
        fabric_rsp.data  <= {address, ~address};
        fabric_rsp.err   <= 1'b0;
      end
    end
  end

  // Responses
  task automatic drive_response(input logic [NodeWidth-1:0] node, input logic [SeqWidth-1:0] seq,
                                input logic [TagWidth-1:0] tag, input logic [LenWidth-1:0] len,
                                input logic [63:0] data, input logic err);
    @(negedge clk);
    fabric_rsp.valid = 1'b1;
    fabric_rsp.node  = node;
    fabric_rsp.seq   = seq;
    fabric_rsp.tag   = tag;
    fabric_rsp.len   = len;
    fabric_rsp.data  = data;
    fabric_rsp.err   = err;
    @(negedge clk);
    fabric_rsp.valid = 1'b0;
  endtask

  // Send responses that match nothing, one per cycle
  task automatic drive_stale_burst(input logic [NodeWidth-1:0] node, input int count);
    for (int i = 0; i < count; i++) begin
      @(negedge clk);
      fabric_rsp.valid = 1'b1;
      fabric_rsp.node  = node;
      fabric_rsp.seq   = SeqWidth'(16'hBEEF + i);
      fabric_rsp.tag   = TagWidth'(i);
      fabric_rsp.len   = LenWidth'(8);
      fabric_rsp.data  = 64'(i);
      fabric_rsp.err   = 1'b0;
    end
    @(negedge clk);
    fabric_rsp.valid = 1'b0;
  endtask

  task automatic drive_failure(input int port, input logic [SeqWidth-1:0] seq,
                               input logic [TagWidth-1:0] tag);
    @(negedge clk);
    if (port == 0) begin
      fail0.valid = 1'b1;
      fail0.seq   = seq;
      fail0.tag   = tag;
    end else if (port == 1) begin
      fail1.valid = 1'b1;
      fail1.seq   = seq;
      fail1.tag   = tag;
    end else begin
      fail2.valid = 1'b1;
      fail2.seq   = seq;
      fail2.tag   = tag;
    end
    @(negedge clk);
    fail0.valid = 1'b0;
    fail1.valid = 1'b0;
    fail2.valid = 1'b0;
  endtask

  // Hub register model
  local_rec_t local_log[$];
  longint local_due[$];
  logic local_err_due[$];
  logic [PioLocalWidth-1:0] local_addr_due[$];

  assign local_if.req_ready = rst_n && local_taken;

  always @(posedge clk) begin
    if (!rst_n) begin
      local_if.rsp_valid <= 1'b0;
      local_due.delete();
      local_err_due.delete();
      local_addr_due.delete();
    end else begin
      local_if.rsp_valid <= 1'b0;
      if (local_if.req_valid && local_if.req_ready) begin
        local_log.push_back('{write: local_if.req_write, addr: local_if.req_addr,
                            wdata: local_if.req_wdata, slice_wdata: local_if.req_slice_wdata,
                            strb: local_if.req_strb});
        if (!local_if.req_write) begin
          local_due.push_back(cycle + LocalDelay);
          local_err_due.push_back(local_if.req_addr == 12'h800);
          local_addr_due.push_back(local_if.req_addr);
        end
      end
      if (local_due.size() > 0 && local_due[0] <= cycle + 1) begin
        void'(local_due.pop_front());
        local_if.rsp_valid <= 1'b1;
        local_if.rsp_err   <= local_err_due.pop_front();
        local_if.rsp_rdata <= 64'h5A5A_0000_0000_0000 | 64'(local_addr_due.pop_front());
      end
    end
  end

  // Read value sink
  rdval_rec_t rdval_log[$];

  assign rdval.ready = rst_n && rdval_taken;

  always @(posedge clk) begin
    if (rst_n && rdval.valid && rdval.ready) begin
      rdval_log.push_back('{op: rdval.op, at: cycle});
    end
  end

  // Membership model
  logic [NumSlices-1:0] live_q;
  logic [NumSlices-1:0] probation_q;
  logic software_we;
  logic [NumSlices-1:0] software_live;
  vo_rec_t vo_log[$];
  logic halt_seen;
  logic halt_follow;
  evt_t evt_log[$];

  assign member.live      = live_q;
  assign member.joining   = '0;
  assign member.probation = probation_q;
  assign member.live_n    = ~live_q;
  assign member.probation_n = ~probation_q;
  assign halt_in          = (halt_follow && halt_seen) || halt_in_force;

  always @(posedge clk) begin
    if (!rst_n) begin
      live_q    <= '0;
      halt_seen <= 1'b0;
    end else begin
      if (software_we) begin
        live_q <= software_live;
      end else if (voteout.req != '0) begin
        live_q <= live_q & ~voteout.req;
      end
      if (voteout.req != '0) begin
        vo_rec_t record;
        record.mask = voteout.req;
        for (int s = 0; s < NumSlices; s++) begin
          record.reason[s] = voteout.reason[s];
        end
        record.at = cycle;
        vo_log.push_back(record);
      end
      if (voteout.halt) begin
        halt_seen <= 1'b1;
      end
      if (evt.evt.valid) begin
        evt_log.push_back(evt.evt);
      end
    end
  end

  // Self-check on the voter's checker outputs
  qtm_evt_if selfcheck_evt ();
  logic freeze;
  logic selfcheck_halt;

  qtm_selfcheck #(
      .NumFatal(1),
      .NumRails(VoterRails + 3 + OutputRails)
  ) u_selfcheck (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .fatal_i   (check.fatal),
      .rails_i   ({output_rails, tx_rail, voteout_rail, decided_rail, check.rails}),
      .halt_req_i(1'b0),
      .freeze_o  (freeze),
      .halt_o    (selfcheck_halt),
      .halt_b_o  (),
      .evt       (selfcheck_evt)
  );

  // Checker outputs
  logic fault_expected;
  logic fatal_expected;
  logic [VoterRails-1:0] rail_flagged;
  logic fatal_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      rail_flagged <= '0;
      fatal_seen   <= 1'b0;
      decided_dropped <= 1'b0;
      voteout_dropped <= 1'b0;
      tx_dropped <= 1'b0;
    end else begin
      for (int r = 0; r < VoterRails; r++) begin
        if (check.rails[r] == 2'b00 || check.rails[r] == 2'b11) begin
          rail_flagged[r] <= 1'b1;
          // The fatal register's inverted copy shows on the state rail as well
          if (!fault_expected && !(r == 2 && fatal_expected && check.fatal)) begin
            fail($sformatf("rail %0d flagged without a fault", r));
          end
        end
      end
      if ((decided_rail == 2'b00 || decided_rail == 2'b11) && !fault_expected &&
          !fatal_expected) begin
        fail("decided op check flagged without a fault");
      end
      if ((voteout_rail == 2'b00 || voteout_rail == 2'b11) && !fault_expected &&
          !fatal_expected) begin
        fail("vote-out check flagged without a fault");
      end
      if ((tx_rail == 2'b00 || tx_rail == 2'b11) && !fault_expected && !fatal_expected) begin
        fail("packet request check flagged without a fault");
      end
      for (int r = 0; r < OutputRails; r++) begin
        if ((output_rails[r] == 2'b00 || output_rails[r] == 2'b11) && !fault_expected &&
            !fatal_expected) begin
          fail($sformatf("output check %0d flagged without a fault", r));
        end
      end
      if (((local_if.req_valid && !local_taken) || (rdval.valid && !rdval_taken) ||
           !evt_agree || op_ready_agree != '1) && !fault_expected && !fatal_expected) begin
        fail("an output dropped by its check without a fault");
      end
      if (tx.valid && !tx_taken) begin
        tx_dropped <= 1'b1;
        if (!fault_expected && !fatal_expected) fail("packet request dropped without a fault");
      end
      if (!voteout_agree) begin
        voteout_dropped <= 1'b1;
        if (!fault_expected && !fatal_expected) fail("vote-out dropped without a fault");
      end
      if (decided && !decided_taken) begin
        decided_dropped <= 1'b1;
        if (!fault_expected && !fatal_expected) fail("decided op dropped without a fault");
      end
      if (check.fatal) begin
        fatal_seen <= 1'b1;
        if (!fatal_expected) begin
          fail("fatal flagged without a fault");
        end
      end
    end
  end

  // Op builders
  function automatic pio_op_t remote_write(input logic [7:0] node, input logic [31:0] address,
                                           input logic [63:0] data, input logic [7:0] strb);
    pio_op_t op;
    op       = '0;
    op.write = 1'b1;
    op.size  = 3'd3;
    op.addr  = {2'b10, 6'd0, node, address};
    op.strb  = strb;
    op.data  = data;
    op.id    = 4'd0;
    return op;
  endfunction

  function automatic pio_op_t remote_read(input logic [7:0] node, input logic [31:0] address,
                                          input logic [2:0] size);
    pio_op_t op;
    op      = '0;
    op.size = size;
    op.addr = {2'b10, 6'd0, node, address};
    op.id   = 4'd1;
    return op;
  endfunction

  function automatic pio_op_t local_access(input logic write, input logic [11:0] offset,
                                           input logic [63:0] data, input logic [7:0] strb);
    pio_op_t op;
    op       = '0;
    op.write = write;
    op.size  = 3'd3;
    op.addr  = {36'd0, offset};
    op.strb  = write ? strb : 8'h00;
    op.data  = write ? data : 64'd0;
    return op;
  endfunction

  function automatic pio_op_t remote_irq(input logic [7:0] node, input logic [31:0] address,
                                         input logic [63:0] data, input logic [7:0] strb);
    pio_op_t op;
    op      = remote_write(node, address, data, strb);
    op.addr = {2'b11, 6'd0, node, address};
    return op;
  endfunction

  task automatic present(input int s, input pio_op_t op, input longint delay);
    slice_queue[s].push_back('{op: op, at: cycle + delay, bad_parity: 1'b0});
  endtask

  task automatic present_all(input logic [NumSlices-1:0] mask, input pio_op_t op,
                             input longint delay);
    for (int s = 0; s < NumSlices; s++) begin
      if (mask[s]) begin
        present(s, op, delay);
      end
    end
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Start a case from reset
  task automatic start_case(input string name, input logic [NumSlices-1:0] live,
                            input logic [NumSlices-1:0] probation, input logic allow_simplex,
                            input int skew);
    $display("[%0d] case %s", cycle, name);
    rst_n = 1'b0;
    for (int s = 0; s < NumSlices; s++) begin
      slice_queue[s].delete();
    end
    tx_log.delete();
    vo_log.delete();
    local_log.delete();
    rdval_log.delete();
    evt_log.delete();
    cfg                  = '0;
    cfg.skew_limit       = TimerWidth'(skew);
    cfg.pio_read_timeout = 20'd5000;
    cfg.allow_simplex    = allow_simplex;
    probation_q          = probation;
    software_we          = 1'b0;
    fault_expected       = 1'b0;
    fatal_expected       = 1'b0;
    tx_ready_random      = 1'b0;
    halt_follow          = 1'b1;
    wait_cycles(3);
    @(negedge clk);
    rst_n         = 1'b1;
    software_we   = 1'b1;
    software_live = live;
    @(negedge clk);
    software_we = 1'b0;
    cfg.enable  = 1'b1;
  endtask

  // Checks
  task automatic expect_tx_count(input int count);
    if (tx_log.size() != count) begin
      fail($sformatf("expected %0d packets, saw %0d", count, tx_log.size()));
    end
  endtask

  task automatic expect_tx(input int index, input pkt_type_e ptype, input logic [7:0] dst,
                           input logic [31:0] address, input int len, input logic [63:0] data);
    tx_req_t req;
    if (index >= tx_log.size()) begin
      fail($sformatf("packet %0d missing", index));
      return;
    end
    req = tx_log[index].req;
    if (req.ptype != ptype || req.dst != dst || req.addr != address || req.len != LenWidth'(len) ||
        (ptype != PKT_READ_REQ && req.data != data)) begin
      fail($sformatf(
           "packet %0d: type %0d dst %h addr %h len %0d data %h",
           index,
           req.ptype,
           req.dst,
           req.addr,
           req.len,
           req.data
           ));
    end
  endtask

  task automatic expect_voteouts(input logic [NumSlices-1:0] mask, input vo_reason_e reason);
    logic [NumSlices-1:0] seen;
    seen = '0;
    foreach (vo_log[i]) begin
      seen = seen | vo_log[i].mask;
      for (int s = 0; s < NumSlices; s++) begin
        if (vo_log[i].mask[s] && vo_log[i].reason[s] != reason) begin
          fail($sformatf("slice %0d vote-out reason %0d, expected %0d", s, vo_log[i].reason[s],
                         reason));
        end
      end
    end
    if (seen != mask) begin
      fail($sformatf("vote-outs %b, expected %b", seen, mask));
    end
  endtask

  task automatic expect_voteout_mask(input logic [NumSlices-1:0] mask);
    logic [NumSlices-1:0] seen;
    seen = '0;
    foreach (vo_log[i]) begin
      seen = seen | vo_log[i].mask;
    end
    if (seen != mask) begin
      fail($sformatf("vote-outs %b, expected %b", seen, mask));
    end
  endtask

  // Check the vote-out of one slice and its own reason
  task automatic expect_slice_voteout(input int s, input vo_reason_e reason);
    bit found;
    found = 1'b0;
    foreach (vo_log[i]) begin
      if (vo_log[i].mask[s]) begin
        found = 1'b1;
        if (vo_log[i].reason[s] != reason) begin
          fail($sformatf("slice %0d vote-out reason %0d, expected %0d", s, vo_log[i].reason[s],
                         reason));
        end
      end
    end
    if (!found) begin
      fail($sformatf("slice %0d not voted out", s));
    end
  endtask

  task automatic expect_halt(input logic halted);
    if (halt_seen != halted) begin
      fail($sformatf("halt %0d, expected %0d", halt_seen, halted));
    end
  endtask

  function automatic int count_events(input evt_code_e code);
    int count;
    count = 0;
    foreach (evt_log[i]) begin
      if (evt_log[i].code == code) begin
        count++;
      end
    end
    return count;
  endfunction

  task automatic expect_events(input evt_code_e code, input int count);
    if (count_events(code) != count) begin
      fail($sformatf("%0d events of code %0d, expected %0d", count_events(code), code, count));
    end
  endtask

  // Check the slices named by every event of one code
  task automatic expect_event_slices(input evt_code_e code, input logic [NumSlices-1:0] mask);
    foreach (evt_log[i]) begin
      if (evt_log[i].code == code && evt_log[i].info[NumSlices-1:0] != mask) begin
        fail($sformatf("event %0d names slices %b, expected %b", code,
                       evt_log[i].info[NumSlices-1:0], mask));
      end
    end
  endtask

  task automatic expect_idle();
    for (int s = 0; s < NumSlices; s++) begin
      if (slice_queue[s].size() != 0 && member.live[s]) begin
        fail($sformatf("slice %0d still holds %0d ops", s, slice_queue[s].size()));
      end
    end
  endtask

  localparam logic [63:0] DataA = 64'h0807_0605_0403_0201;
  localparam logic [63:0] DataB = 64'h1817_1615_1413_1211;
  localparam logic [63:0] DataC = 64'h2827_2625_2423_2221;

  logic [VoterDepth-1:0] flipped_parity;
  logic flipped_bit;

  // Cases
  // Values forced by the fault cases
  logic [NumSlices-1:0] fault_lead;
  logic [IndexWidth-1:0] fault_index;
  vote_state_t fault_state;
  tx_req_t fault_request;
  logic [NumSlices-1:0][PioDataWidth-1:0] fault_data;
  logic [PioDataWidth-1:0] fault_value;
  logic [NumSlices-1:0] fault_mask;

  // Copies of the control core that differ, or a FIFO read whose entry is not
  // the head op that the second copy expects
  function automatic logic copies_disagree();
    logic wrong_read;
    wrong_read = u_dut.decision_b.execute && !u_dut.decision_b.use_dissent &&
        (u_dut.exec_in.op !== u_dut.entry_op_q[u_dut.state_b.head[IndexWidth-1:0]]);
    return (u_dut.state_a !== u_dut.state_b) || (u_dut.lead !== u_dut.lead_b) ||
        (u_dut.record !== u_dut.record_b) || (u_dut.decision_a !== u_dut.decision_b) ||
        wrong_read || (tx.valid && u_dut.u_exec.req_q !== u_dut.u_exec.req_check_q) ||
        (u_dut.stage_ready !== (~u_dut.state_b.live_prev | u_dut.record_b));
  endfunction

  bit keep_majority = 1'b0;

  // Force one fault in the first control copy while three ops are voted, then
  // check freeze and halt within two cycles and that no wrong op could leave
  task automatic voter_fault(input string path);
    pio_op_t ops[3];
    longint disagree_at;
    longint freeze_at;
    longint halt_at;
    int executed;
    bit injected;

    start_case({"fault_", path}, 3'b111, 3'b000, 1'b1, 40);
    fault_expected = 1'b1;
    fatal_expected = 1'b1;

    // The voter's own assertions see the faulty copy and are switched off, and so is the
    // majority check, because a faulty copy can execute a wrong op before the freeze
    force u_dut.u_checker.check_enable = 1'b0;
    if (!keep_majority) force u_dut.u_majority_checker.check_enable = 1'b0;
    ops[0] = remote_write(8'h05, 32'h1000, DataA, 8'hFF);
    ops[1] = remote_write(8'h05, 32'h2000, DataB, 8'hFF);
    ops[2] = remote_write(8'h05, 32'h3000, DataC, 8'hFF);
    for (int i = 0; i < 3; i++) begin
      if (path == "deadline" || path == "stage_pop") begin
        // Slice 2 lags, so the deadline comparison decides its fate
        present_all(3'b011, ops[i], 1 + 6 * i);
        present(2, ops[i], 4 + 6 * i);
      end else begin
        present_all(3'b111, ops[i], 1 + 6 * i);
      end
    end

    // Inject at a negative edge, on the third op's leader or head decision
    disagree_at = -1;
    freeze_at = -1;
    halt_at = -1;
    executed = 0;
    injected = 1'b0;
    for (int i = 0; i < 60; i++) begin
      @(negedge clk);
      if (!injected) begin
        case (path)
          "leader_choice": begin
            if (u_dut.lead_b != '0 && u_dut.tail_q == op_num_t'(2)) begin
              fault_lead = {u_dut.lead_b[NumSlices-2:0], u_dut.lead_b[NumSlices-1]};
              force u_dut.u_core_a.lead = fault_lead;
              injected = 1'b1;
            end
          end
          "read_select": begin
            if (u_dut.decision_b.execute && u_dut.head_q == op_num_t'(2)) begin
              fault_index = u_dut.head_index - 1'b1;
              force u_dut.head_index = fault_index;
              injected = 1'b1;
            end
          end
          "op_number": begin
            if (u_dut.decision_b.execute && u_dut.head_q == op_num_t'(1)) begin
              fault_state = u_dut.u_core_a.state_d;
              fault_state.head = fault_state.head + op_num_t'(1);
              fault_state.head_next = fault_state.head_next + op_num_t'(1);
              force u_dut.u_core_a.state_d = fault_state;
              injected = 1'b1;
            end
          end
          "stage_pop": begin
            if (u_dut.record[1] && u_dut.tail_q == op_num_t'(2)) begin
              fault_mask = u_dut.stage_ready & 3'b101;
              force u_dut.stage_ready = fault_mask;
              injected = 1'b1;
            end
          end
          "deadline": begin
            if (u_dut.tail_q == op_num_t'(3) && u_dut.done_q[2] != op_num_t'(3)) begin
              force u_dut.passed = '1;
              injected = 1'b1;
            end
          end
          "request": begin
            if (u_dut.u_exec.load && tx_log.size() == 1) begin
              fault_request = u_dut.u_exec.req_d;
              fault_request.data[0] = !fault_request.data[0];
              force u_dut.u_exec.req_d = fault_request;
              injected = 1'b1;
            end
          end
          default: begin
            if (u_dut.decision_b.execute && u_dut.head_q == op_num_t'(1)) begin
              fault_state = u_dut.u_core_a.state_d;
              fault_state.bad[2] = 1'b1;
              force u_dut.u_core_a.state_d = fault_state;
              injected = 1'b1;
            end
          end
        endcase
      end else begin
        release u_dut.u_core_a.lead;
        release u_dut.head_index;
        release u_dut.u_core_a.state_d;
        release u_dut.u_exec.req_d;
        release u_dut.passed;
        release u_dut.stage_ready;
      end
      @(posedge clk);
      if (copies_disagree() && disagree_at < 0) begin
        disagree_at = cycle;
      end
      if (freeze && freeze_at < 0) begin
        freeze_at = cycle;
      end
      if (selfcheck_halt && halt_at < 0) begin
        halt_at = cycle;
      end
    end

    release u_dut.u_checker.check_enable;
    release u_dut.u_majority_checker.check_enable;

    // Report and judge
    $display("  %s: disagreement at %0d, freeze at +%0d, halt at +%0d, %0d requests", path,
             disagree_at, freeze_at - disagree_at, halt_at - disagree_at, tx_log.size());
    if (!injected || disagree_at < 0) begin
      fail($sformatf("%s: the fault was not injected or made no disagreement", path));
    end else if (freeze_at < 0 || freeze_at - disagree_at > 2 || halt_at < 0 ||
                 halt_at - disagree_at > 2) begin
      fail($sformatf("%s: no freeze and halt within two cycles", path));
    end
    foreach (tx_log[i]) begin
      bit known;
      known = 1'b0;
      if (i < 3) begin
        known = tx_log[i].req.data == ops[i].data && tx_log[i].req.addr[31:0] == ops[i].addr[31:0];
      end
      // The first flit can leave no earlier than 1 + 5 cycles after the request
      if (!known && (freeze_at < 0 || freeze_at >= tx_log[i].at + 6)) begin
        fail($sformatf("%s: wrong request %0d could leave before the freeze", path, i));
      end
    end
  endtask

  // Force one fault on a path that has a single copy and a parity bit or a
  // second copy, and check that the hub freezes within three cycles of the
  // first wrong value at the voter's outputs
  task automatic late_fault(input string path);
    pio_op_t ops[3];
    longint wrong_at;
    longint freeze_at;
    bit injected;

    start_case({"late_", path}, 3'b111, 3'b000, 1'b1, 40);
    fault_expected = 1'b1;
    fatal_expected = 1'b1;
    force u_dut.u_checker.check_enable = 1'b0;
    case (path)
      "head_parity": begin
        // A read that gets no answer keeps execution busy behind the third op
        ops[0] = remote_read(8'h05, 32'h1000, 3'd3);
        ops[1] = remote_write(8'h05, 32'h2000, DataB, 8'hFF);
        ops[2] = remote_write(8'h05, 32'h3000, DataC, 8'hFF);
      end
      "rendezvous_data": begin
        ops[0] = local_access(1'b1, 12'h118, DataA, 8'hFF);
        ops[1] = local_access(1'b1, 12'h008, DataB, 8'hFF);
        ops[2] = local_access(1'b1, 12'h010, DataC, 8'hFF);
      end
      "read_value": begin
        ops[0] = local_access(1'b0, 12'h008, '0, '0);
        ops[1] = local_access(1'b1, 12'h010, DataB, 8'hFF);
        ops[2] = local_access(1'b1, 12'h018, DataC, 8'hFF);
      end
      default: begin
        ops[0] = remote_write(8'h05, 32'h1000, DataA, 8'hFF);
        ops[1] = remote_write(8'h05, 32'h2000, DataB, 8'hFF);
        ops[2] = remote_write(8'h05, 32'h3000, DataC, 8'hFF);
      end
    endcase
    if (path == "rendezvous_data") begin
      present(0, local_access(1'b1, 12'h118, DataA, 8'hFF), 1);
      present(1, local_access(1'b1, 12'h118, DataB, 8'hFF), 1);
      present(2, local_access(1'b1, 12'h118, DataC, 8'hFF), 1);
      for (int i = 1; i < 3; i++) begin
        present_all(3'b111, ops[i], 2 + 2 * i);
      end
    end else begin
      for (int i = 0; i < 3; i++) begin
        present_all(3'b111, ops[i], 1 + 2 * i);
      end
    end

    wrong_at = -1;
    freeze_at = -1;
    injected = 1'b0;
    for (int i = 0; i < 40; i++) begin
      @(negedge clk);
      if (!injected) begin
        case (path)
          "head_parity": begin
            if (u_dut.decision_a.execute && u_dut.head_q == op_num_t'(2)) begin
              flipped_bit = !u_dut.head_parity;
              force u_dut.head_parity = flipped_bit;
              injected = 1'b1;
            end
          end
          "rendezvous_data": begin
            if (u_dut.state_a.rdv_valid == 3'b111) begin
              fault_data = u_dut.rdv_data_q;
              fault_data[1][0] = !fault_data[1][0];
              force u_dut.rdv_data_q = fault_data;
              injected = 1'b1;
            end
          end
          "read_value": begin
            if (rdval.valid) begin
              fault_value = u_dut.u_exec.value_q;
              fault_value[5] = !fault_value[5];
              force u_dut.u_exec.value_q = fault_value;
              injected = 1'b1;
            end
          end
          "send_state": begin
            if (tx_log.size() == 3 && u_dut.u_exec.state_q == u_dut.u_exec.XIdle) begin
              force u_dut.u_exec.state_q = u_dut.u_exec.XSend;
              injected = 1'b1;
            end
          end
          "voteout": begin
            if (u_dut.head_q == op_num_t'(1)) begin
              fault_mask = 3'b010;
              force u_dut.voteout_q = fault_mask;
              injected = 1'b1;
            end
          end
          default: ;
        endcase
      end else if (path != "rendezvous_data") begin
        release u_dut.head_parity;
        release u_dut.u_exec.value_q;
        release u_dut.voteout_q;
        release u_dut.u_exec.state_q;
      end
      @(posedge clk);
      if (wrong_at < 0) begin
        case (path)
          "head_parity":
          if (u_dut.decision_a.execute &&
              (^{u_dut.head_op, u_dut.head_parity, u_dut.head_fold_b, u_dut.head_phase})) begin
            wrong_at = cycle;
          end
          "rendezvous_data":
          if (local_if.req_valid && local_if.req_addr == 12'h118) begin
            if (local_if.req_slice_wdata[1] != DataB) begin
              wrong_at = cycle;
            end
          end
          "read_value":
          if (rdval.valid && rdval.op.data[5] != 1'b0) begin
            wrong_at = cycle;
          end
          "voteout":
          if (voteout.req != '0) begin
            wrong_at = cycle;
          end
          "send_state":
          if (injected && tx.valid) begin
            wrong_at = cycle;
          end
          default: ;
        endcase
      end
      if (freeze && freeze_at < 0) begin
        freeze_at = cycle;
      end
    end
    release u_dut.rdv_data_q;
    release u_dut.u_checker.check_enable;

    $display("  %s: wrong value at %0d, freeze at +%0d, %0d requests", path, wrong_at,
             freeze_at - wrong_at, tx_log.size());
    if (!injected || wrong_at < 0) begin
      fail($sformatf("%s: the fault was not injected or reached no output", path));
    end else if (freeze_at < 0 || freeze_at - wrong_at > 3) begin
      fail($sformatf("%s: no freeze within three cycles of the wrong value", path));
    end
    foreach (tx_log[i]) begin
      if (tx_log[i].at >= wrong_at && (freeze_at < 0 || freeze_at >= tx_log[i].at + 6)) begin
        fail($sformatf("%s: request %0d could leave before the freeze", path, i));
      end
    end
  endtask

  // Let one leader write land in the wrong FIFO entry, so that the head read
  // later finds the op of the last generation under a good tag, and check
  // that the folded parity freezes the hub within three cycles of the decision
  localparam int unsigned EntryFaultOps = VoterDepth + 4;
  localparam int unsigned EntryFaultAt = VoterDepth + 1;

  logic [NumSlices-1:0][IndexWidth-1:0] fault_entry;

  task automatic entry_fault();
    pio_op_t ops[EntryFaultOps];
    longint wrong_at;
    longint freeze_at;
    bit injected;

    start_case("fault_entry_write", 3'b111, 3'b000, 1'b1, 40);
    fault_expected = 1'b1;
    fatal_expected = 1'b1;

    // Hold the join logic's check of the decided op at a good word, so that
    // the case measures the voter's own check of the head entry, which the
    // join logic's check would otherwise meet in the same cycle
    force decided_rail = 2'b01;
    for (int i = 0; i < EntryFaultOps; i++) begin
      ops[i] = remote_write(8'h05, 32'h1000 + 32'(8 * i), {8{8'(i + 1)}}, 8'hFF);
      present_all(3'b111, ops[i], 1 + 2 * i);
    end

    // Inject at a negative edge, on the write of the second generation's op
    wrong_at = -1;
    freeze_at = -1;
    injected = 1'b0;
    for (int i = 0; i < 8 * EntryFaultOps; i++) begin
      @(negedge clk);
      if (!injected && u_dut.lead != '0 &&
          u_dut.done_q[0] == op_num_t'(EntryFaultAt)) begin
        fault_entry = u_dut.entry_index;
        for (int s = 0; s < NumSlices; s++) begin
          fault_entry[s][0] = !fault_entry[s][0];
        end
        force u_dut.entry_index = fault_entry;
        injected = 1'b1;
      end else if (injected) begin
        release u_dut.entry_index;
      end
      @(posedge clk);
      if (wrong_at < 0 && u_dut.decided_o &&
          u_dut.decided_op_o !== ops[int'(u_dut.head_q)]) begin
        wrong_at = cycle;
      end
      if (freeze && freeze_at < 0) begin
        freeze_at = cycle;
      end
    end
    release u_dut.entry_index;

    // Report and judge
    $display("  entry_write: wrong decision at %0d, freeze at +%0d, %0d requests", wrong_at,
             freeze_at - wrong_at, tx_log.size());
    if (!injected || wrong_at < 0) begin
      fail("entry_write: the fault was not injected or decided no wrong op");
    end else if (freeze_at < 0 || freeze_at - wrong_at > 3) begin
      fail("entry_write: no freeze within three cycles of the wrong decision");
    end
    foreach (tx_log[i]) begin
      // The first flit can leave no earlier than 1 + 5 cycles after the request
      if (tx_log[i].req.data != ops[i].data &&
          (freeze_at < 0 || freeze_at >= tx_log[i].at + 6)) begin
        fail($sformatf("entry_write: wrong request %0d could leave before the freeze", i));
      end
    end
    release decided_rail;
  endtask

  // Hold one stored op bit of a leader FIFO entry at zero, as a broken flop
  // would, and present every op from all live slices in the same cycle, so
  // that the followers compare with the leader's stage copy and the entry is
  // read only at the decision. The check there must freeze the hub within
  // three cycles of the first wrong decided op.
  localparam int unsigned StoredFaultOps = 2 * VoterDepth;
  localparam int unsigned StoredFaultEntry = 7;

  task automatic stored_fault(input logic [NumSlices-1:0] live);
    pio_op_t ops[StoredFaultOps];
    longint wrong_at;
    longint freeze_at;

    start_case($sformatf("fault_stored_bit_%b", live), live, 3'b000, 1'b1, 40);
    fault_expected = 1'b1;
    fatal_expected = 1'b1;
    force decided_rail = 2'b01;
    force u_dut.entry_op_q[StoredFaultEntry].data[1] = 1'b0;
    for (int i = 0; i < StoredFaultOps; i++) begin
      ops[i] = remote_write(8'h05, 32'h1000 + 32'(8 * i), {8'(i), 56'hA6_A6A6_A6A6_A6A6}, 8'hFF);
      present_all(live, ops[i], 1 + 2 * i);
    end

    // Watch the decisions
    wrong_at = -1;
    freeze_at = -1;
    for (int i = 0; i < 8 * StoredFaultOps; i++) begin
      @(posedge clk);
      if (wrong_at < 0 && u_dut.decided_o &&
          u_dut.decided_op_o !== ops[int'(u_dut.head_q)]) begin
        wrong_at = cycle;
      end
      if (freeze && freeze_at < 0) begin
        freeze_at = cycle;
      end
    end
    release u_dut.entry_op_q[StoredFaultEntry].data[1];
    release decided_rail;

    // Report and judge
    $display("  stored_bit %b: wrong decision at %0d, freeze at +%0d, %0d requests", live,
             wrong_at, freeze_at - wrong_at, tx_log.size());
    if (wrong_at < 0) begin
      fail("stored_bit: no wrong op was decided");
    end else if (freeze_at < 0 || freeze_at - wrong_at > 3) begin
      fail("stored_bit: no freeze within three cycles of the wrong decision");
    end
    foreach (tx_log[i]) begin
      if (tx_log[i].req.data != ops[i].data && (freeze_at < 0 || freeze_at >= tx_log[i].at + 6)) begin
        fail($sformatf("stored_bit: wrong request %0d could leave before the freeze", i));
      end
    end
  endtask

  // Make the first execution copy load the next op while its request waits
  // for the transmit side, so that both of its request registers change
  // together, and check that the comparison with the second copy freezes the
  // hub within three cycles
  localparam int unsigned ExecFaultOps = 8;
  localparam int unsigned EvenParityOffsets[ExecFaultOps] = '{0, 3, 5, 6, 9, 10, 12, 15};

  task automatic exec_fault();
    pio_op_t ops[ExecFaultOps];
    longint wrong_at;
    longint freeze_at;
    bit injected;

    start_case("fault_exec_load", 3'b111, 3'b000, 1'b1, 40);
    fault_expected  = 1'b1;
    fatal_expected  = 1'b1;
    tx_ready_random = 1'b1;
    // Give every op the same request parity, so that only the comparison of
    // the two execution copies, and not the request's code, sees the swap
    for (int i = 0; i < ExecFaultOps; i++) begin
      ops[i] = remote_write(8'h05, 32'h2000 + 32'(8 * EvenParityOffsets[i]), {8{8'(i + 16)}}, 8'hFF);
      present_all(3'b111, ops[i], 1 + i);
    end

    // Inject at a negative edge, while a request waits and the next op is decided
    wrong_at = -1;
    freeze_at = -1;
    injected = 1'b0;
    for (int i = 0; i < 20 * ExecFaultOps; i++) begin
      @(negedge clk);
      if (!injected && tx.valid && !tx.ready && u_dut.op_valid_q) begin
        force u_dut.u_exec.load = 1'b1;
        injected = 1'b1;
      end else if (injected) begin
        release u_dut.u_exec.load;
      end
      @(posedge clk);
      if (wrong_at < 0 && tx.valid && tx.req !== u_dut.tx_req_b.req) begin
        wrong_at = cycle;
      end
      if (freeze && freeze_at < 0) begin
        freeze_at = cycle;
      end
    end
    release u_dut.u_exec.load;

    // Report and judge
    $display("  exec_load: wrong request at %0d, freeze at +%0d, %0d requests", wrong_at,
             freeze_at - wrong_at, tx_log.size());
    if (!injected || wrong_at < 0) begin
      fail("exec_load: the fault was not injected or changed no request");
    end else if (freeze_at < 0 || freeze_at - wrong_at > 3) begin
      fail("exec_load: no freeze within three cycles of the wrong request");
    end
    foreach (tx_log[i]) begin
      if (tx_log[i].req.data != ops[i].data &&
          (freeze_at < 0 || freeze_at >= tx_log[i].at + 6)) begin
        fail($sformatf("exec_load: wrong request %0d could leave before the freeze", i));
      end
    end
  endtask

  // Keep the old op in slice 0's input stage while it loads the next one, in
  // simplex, so that the stale op is shown again with a good parity, and check
  // that the toggle of the second stage freezes the hub within three cycles.
  // The ops share one parity, so that the parity pair cannot tell them apart.
  localparam int unsigned StageFaultOps = 8;

  logic [$bits(pio_op_t)+1:0] fault_stage;

  task automatic stage_fault();
    pio_op_t ops[StageFaultOps];
    longint wrong_at;
    longint freeze_at;
    int executed;
    bit injected;

    start_case("fault_stage_hold", 3'b001, 3'b000, 1'b1, 40);
    fault_expected = 1'b1;
    fatal_expected = 1'b1;
    for (int i = 0; i < StageFaultOps; i++) begin
      ops[i] = remote_write(8'h05, 32'h3000 + 32'(8 * i), {8{8'(i + 32)}}, 8'hFF);
      // Give every op the same parity, so that only the toggle tells them apart
      ops[i].data[63] = ops[i].data[63] ^ (^ops[i]);
      present(0, ops[i], 1 + i);
    end

    // Inject at a negative edge, when the stage pops one op and takes the next
    wrong_at = -1;
    freeze_at = -1;
    executed = 0;
    injected = 1'b0;
    for (int i = 0; i < 20 * StageFaultOps; i++) begin
      @(negedge clk);
      if (!injected && u_dut.stage_valid[0] && u_dut.stage_ready[0] &&
          u_dut.stage_in_valid[0] && u_dut.stage_in_ready[0] && executed >= 2) begin
        fault_stage = u_dut.g_slice[0].u_stage.out_data_q;
        force u_dut.g_slice[0].u_stage.out_data_q = fault_stage;
        injected = 1'b1;
      end else if (injected) begin
        release u_dut.g_slice[0].u_stage.out_data_q;
      end
      @(posedge clk);
      if (u_dut.decided_o && !freeze) begin
        if (wrong_at < 0 && (executed >= StageFaultOps || u_dut.decided_op_o !== ops[executed])) begin
          wrong_at = cycle;
        end
        executed++;
      end
      if (freeze && freeze_at < 0) begin
        freeze_at = cycle;
      end
    end
    release u_dut.g_slice[0].u_stage.out_data_q;

    // Report and judge
    $display("  stage_hold: wrong decision at %0d, freeze at +%0d, %0d requests", wrong_at,
             freeze_at - wrong_at, tx_log.size());
    if (!injected || wrong_at < 0) begin
      fail("stage_hold: the fault was not injected or decided no wrong op");
    end else if (freeze_at < 0 || freeze_at - wrong_at > 3) begin
      fail("stage_hold: no freeze within three cycles of the wrong decision");
    end
    foreach (tx_log[i]) begin
      if (tx_log[i].req.data != ops[i].data &&
          (freeze_at < 0 || freeze_at >= tx_log[i].at + 6)) begin
        fail($sformatf("stage_hold: wrong request %0d could leave before the freeze", i));
      end
    end
  endtask

  // Move the first core's timer ahead while slice 2 lags within the skew
  // limit, so that its deadline would pass early, and check that the pair
  // with the second timer freezes the hub before any vote-out
  localparam int unsigned TimerFaultOps = 4;
  localparam int unsigned TimerFaultLag = 10;

  time_t fault_time;

  task automatic timer_fault();
    pio_op_t ops[TimerFaultOps];
    longint forced_at;
    longint freeze_at;
    longint voteout_at;

    start_case("fault_timer", 3'b111, 3'b000, 1'b1, 40);
    fault_expected = 1'b1;
    fatal_expected = 1'b1;
    for (int i = 0; i < TimerFaultOps; i++) begin
      ops[i] = remote_write(8'h05, 32'h4000 + 32'(8 * i), {8{8'(i + 48)}}, 8'hFF);
      present_all(3'b011, ops[i], 1 + 4 * i);
      present(2, ops[i], 1 + 4 * i + TimerFaultLag);
    end

    // Inject at a negative edge, once the first leader waits for slice 2
    forced_at = -1;
    freeze_at = -1;
    voteout_at = -1;
    for (int i = 0; i < 30 * TimerFaultOps; i++) begin
      @(negedge clk);
      if (forced_at < 0 && u_dut.tail_q != '0 && u_dut.done_q[2] == '0) begin
        fault_time = u_dut.now_q + time_t'(35);
        force u_dut.now_q = fault_time;
        forced_at = cycle;
      end else if (forced_at >= 0) begin
        release u_dut.now_q;
      end
      @(posedge clk);
      if (voteout.req != '0 && voteout_at < 0) begin
        voteout_at = cycle;
      end
      if (freeze && freeze_at < 0) begin
        freeze_at = cycle;
      end
    end
    release u_dut.now_q;

    // Report and judge
    $display("  timer: forced at %0d, freeze at +%0d, vote-out at +%0d", forced_at,
             freeze_at - forced_at, voteout_at - forced_at);
    if (forced_at < 0) begin
      fail("timer: the fault was not injected");
    end else if (freeze_at < 0 || freeze_at - forced_at > 3) begin
      fail("timer: no freeze within three cycles of the fault");
    end else if (voteout_at >= 0 && voteout_at < freeze_at) begin
      fail("timer: a vote-out left before the freeze");
    end
  endtask

  // Keep the old op in the buffer of decided ops while it loads the next
  // one, so that execution takes the stale op again with a good parity, and
  // check that the toggle of the second buffer control freezes the hub within
  // three cycles of the wrong request
  localparam int unsigned DecidedFaultOps = 8;

  logic [$bits(pio_op_t)+NumSlices*(PioDataWidth+1)+1:0] fault_decided;

  task automatic decided_fault();
    pio_op_t ops[DecidedFaultOps];
    longint wrong_at;
    longint freeze_at;
    bit injected;

    start_case("fault_decided_hold", 3'b111, 3'b000, 1'b1, 40);
    fault_expected = 1'b1;
    fatal_expected = 1'b1;
    for (int i = 0; i < DecidedFaultOps; i++) begin
      ops[i] = remote_write(8'h05, 32'h5000 + 32'(8 * i), {8{8'(i + 64)}}, 8'hFF);
      present_all(3'b111, ops[i], 1 + i);
    end

    // Inject at a negative edge, when the buffer passes one op on and takes the next
    wrong_at = -1;
    freeze_at = -1;
    injected = 1'b0;
    for (int i = 0; i < 20 * DecidedFaultOps; i++) begin
      @(negedge clk);
      if (!injected && u_dut.op_valid_q && u_dut.op_ready && u_dut.decision_a.execute &&
          u_dut.exec_in_ready && tx_log.size() >= 1) begin
        fault_decided = u_dut.u_decided.out_data_q;
        force u_dut.u_decided.out_data_q = fault_decided;
        injected = 1'b1;
      end else if (injected) begin
        release u_dut.u_decided.out_data_q;
      end
      @(posedge clk);
      if (wrong_at < 0 && tx.valid && tx_log.size() < DecidedFaultOps &&
          tx.req.data != ops[tx_log.size()].data) begin
        wrong_at = cycle;
      end
      if (freeze && freeze_at < 0) begin
        freeze_at = cycle;
      end
    end
    release u_dut.u_decided.out_data_q;

    // Report and judge
    $display("  decided_hold: wrong request at %0d, freeze at +%0d, %0d requests", wrong_at,
             freeze_at - wrong_at, tx_log.size());
    if (!injected || wrong_at < 0) begin
      fail("decided_hold: the fault was not injected or offered no wrong request");
    end else if (freeze_at < 0 || freeze_at - wrong_at > 3) begin
      fail("decided_hold: no freeze within three cycles of the wrong request");
    end
    foreach (tx_log[i]) begin
      if (tx_log[i].req.data != ops[i].data &&
          (freeze_at < 0 || freeze_at >= tx_log[i].at + 6)) begin
        fail($sformatf("decided_hold: wrong request %0d could leave before the freeze", i));
      end
    end
  endtask

  // Invert the parity or the second flag of one decided op on its way to the
  // join logic, and check that the op is dropped and the hub frozen within
  // two cycles. The voter's own checks see nothing.
  localparam int unsigned CodeFaultOps = 4;

  logic code_fault_bit;
  logic [NumSlices-1:0] code_fault_mask;
  logic code_fault_case = 1'b0;

  // Switch the output code assertions off while a fault inside the voter
  // reaches the decided op, and on for the faults injected at its output
  always @(fault_expected or fatal_expected or code_fault_case) begin
    if ((fault_expected || fatal_expected) && !code_fault_case) begin
      force u_decided_check.u_code_check_checker.check_enable = 1'b0;
      force u_voteout_check.u_copy_check_checker.check_enable = 1'b0;
      force u_tx_check.u_code_check_checker.check_enable = 1'b0;
      force u_local_check.u_code_check_checker.check_enable = 1'b0;
      force g_local_check[0].u_check.u_code_check_checker.check_enable = 1'b0;
      force g_local_check[1].u_check.u_code_check_checker.check_enable = 1'b0;
      force g_local_check[2].u_check.u_code_check_checker.check_enable = 1'b0;
      force u_rdval_check.u_code_check_checker.check_enable = 1'b0;
      force u_evt_check.u_copy_check_checker.check_enable = 1'b0;
      force g_ready_check[0].u_check.u_copy_check_checker.check_enable = 1'b0;
      force g_ready_check[1].u_check.u_copy_check_checker.check_enable = 1'b0;
      force g_ready_check[2].u_check.u_copy_check_checker.check_enable = 1'b0;
    end else begin
      release u_decided_check.u_code_check_checker.check_enable;
      release u_voteout_check.u_copy_check_checker.check_enable;
      release u_tx_check.u_code_check_checker.check_enable;
      release u_local_check.u_code_check_checker.check_enable;
      release g_local_check[0].u_check.u_code_check_checker.check_enable;
      release g_local_check[1].u_check.u_code_check_checker.check_enable;
      release g_local_check[2].u_check.u_code_check_checker.check_enable;
      release u_rdval_check.u_code_check_checker.check_enable;
      release u_evt_check.u_copy_check_checker.check_enable;
      release g_ready_check[0].u_check.u_copy_check_checker.check_enable;
      release g_ready_check[1].u_check.u_copy_check_checker.check_enable;
      release g_ready_check[2].u_check.u_copy_check_checker.check_enable;
    end
  end

  task automatic code_fault(input bit flag);
    pio_op_t ops[CodeFaultOps];
    longint forced_at;
    longint freeze_at;
    string name;

    name = flag ? "decided_flag" : "decided_code";
    code_fault_case = 1'b1;
    start_case({"fault_", name}, 3'b111, 3'b000, 1'b1, 40);
    fault_expected = 1'b1;
    for (int i = 0; i < CodeFaultOps; i++) begin
      ops[i] = remote_write(8'h05, 32'h7000 + 32'(8 * i), {8{8'(i + 96)}}, 8'hFF);
      present_all(3'b111, ops[i], 1 + 4 * i);
    end

    // Inject at a negative edge, while the second op is decided
    forced_at = -1;
    freeze_at = -1;
    for (int i = 0; i < 40 * CodeFaultOps; i++) begin
      @(negedge clk);
      if (forced_at < 0 && decided && tx_log.size() >= 1) begin
        code_fault_bit = !decided_parity;
        if (flag) force decided_b = 1'b0;
        else force decided_parity = code_fault_bit;
        forced_at = cycle;
      end else begin
        release decided_b;
        release decided_parity;
      end
      @(posedge clk);
      if (freeze && freeze_at < 0) begin
        freeze_at = cycle;
      end
    end
    release decided_b;
    release decided_parity;

    // Report and judge
    $display("  %s: forced at %0d, freeze at +%0d, dropped %0d", name, forced_at,
             freeze_at - forced_at, decided_dropped);
    if (forced_at < 0) begin
      fail({name, ": the fault was not injected"});
    end else if (!decided_dropped) begin
      fail({name, ": the check passed the op with a bad code"});
    end else if (freeze_at < 0 || freeze_at - forced_at > 3) begin
      fail({name, ": no freeze within three cycles of the bad code"});
    end
  endtask

  // Flip one bit of the vote-out's second copy on its way to membership, with
  // no vote-out in either copy and then during one, and check that the
  // request is dropped and the hub frozen within two cycles
  task automatic copy_fault(input bit during_voteout);
    pio_op_t ops[CodeFaultOps];
    longint forced_at;
    longint freeze_at;
    string name;

    name = during_voteout ? "voteout_copy_request" : "voteout_copy_idle";
    code_fault_case = 1'b1;
    start_case({"fault_", name}, 3'b111, 3'b000, 1'b1, 40);
    fault_expected = 1'b1;
    for (int i = 0; i < CodeFaultOps; i++) begin
      ops[i] = remote_write(8'h05, 32'h7800 + 32'(8 * i), {8{8'(i + 112)}}, 8'hFF);
      if (during_voteout && i == 1) begin
        present(0, ops[i], 1 + 4 * i);
        present(1, ops[i], 1 + 4 * i);
        ops[i].data[0] = !ops[i].data[0];
        present(2, ops[i], 1 + 4 * i);
      end else begin
        present_all(3'b111, ops[i], 1 + 4 * i);
      end
    end

    // Inject at a negative edge, in the vote-out's cycle or after the first packet
    forced_at = -1;
    freeze_at = -1;
    for (int i = 0; i < 40 * CodeFaultOps; i++) begin
      @(negedge clk);
      if (forced_at < 0 && (during_voteout ? voteout.req != '0 : tx_log.size() >= 1)) begin
        code_fault_mask = voteout_b.req ^ 3'b100;
        force voteout_b.req = code_fault_mask;
        forced_at = cycle;
      end else begin
        release voteout_b.req;
      end
      @(posedge clk);
      if (freeze && freeze_at < 0) begin
        freeze_at = cycle;
      end
    end
    release voteout_b.req;

    // Report and judge
    $display("  %s: forced at %0d, freeze at +%0d, dropped %0d", name, forced_at,
             freeze_at - forced_at, voteout_dropped);
    if (forced_at < 0) begin
      fail({name, ": the fault was not injected"});
    end else if (!voteout_dropped) begin
      fail({name, ": the check passed a vote-out that differs from its copy"});
    end else if (freeze_at < 0 || freeze_at - forced_at > 3) begin
      fail({name, ": no freeze within three cycles of the difference"});
    end
  endtask

  // Flip one bit of a packet request, its parity or its second valid on the
  // way to the destination table, and check that the request is never taken
  // and the hub frozen within three cycles
  typedef enum int {
    RequestData,
    RequestParity,
    RequestValid
  } request_fault_e;

  task automatic request_fault(input request_fault_e kind);
    pio_op_t ops[CodeFaultOps];
    tx_req_t wrong_req;
    longint forced_at;
    longint freeze_at;
    string name;

    case (kind)
      RequestData: name = "request_data";
      RequestParity: name = "request_parity";
      default: name = "request_valid";
    endcase
    code_fault_case = 1'b1;
    start_case({"fault_", name}, 3'b111, 3'b000, 1'b1, 40);
    fault_expected = 1'b1;
    for (int i = 0; i < CodeFaultOps; i++) begin
      ops[i] = remote_write(8'h05, 32'h7c00 + 32'(8 * i), {8{8'(i + 48)}}, 8'hFF);
      present_all(3'b111, ops[i], 1 + 4 * i);
    end

    // Inject at a negative edge, while the second request is offered
    forced_at = -1;
    freeze_at = -1;
    wrong_req = '0;
    for (int i = 0; i < 40 * CodeFaultOps; i++) begin
      @(negedge clk);
      if (forced_at < 0 && tx.valid && tx_log.size() >= 1) begin
        case (kind)
          RequestData: begin
            // The voter's own hold assertion sees the line change as well
            force u_dut.u_checker.check_enable = 1'b0;
            wrong_req = tx.req;
            wrong_req.data[0] = !wrong_req.data[0];
            force tx.req = wrong_req;
          end
          RequestParity: begin
            code_fault_bit = !tx_parity;
            force tx_parity = code_fault_bit;
          end
          default: force tx_valid_b = 1'b0;
        endcase
        forced_at = cycle;
      end else begin
        release tx.req;
        release tx_parity;
        release tx_valid_b;
      end
      @(posedge clk);
      if (freeze && freeze_at < 0) begin
        freeze_at = cycle;
      end
    end
    release tx.req;
    release tx_parity;
    release tx_valid_b;
    release u_dut.u_checker.check_enable;

    // Report and judge
    $display("  %s: forced at %0d, freeze at +%0d, dropped %0d, %0d requests", name, forced_at,
             freeze_at - forced_at, tx_dropped, tx_log.size());
    if (forced_at < 0) begin
      fail({name, ": the fault was not injected"});
    end else if (!tx_dropped) begin
      fail({name, ": the check passed a request with a bad code"});
    end else if (freeze_at < 0 || freeze_at - forced_at > 3) begin
      fail({name, ": no freeze within three cycles of the bad code"});
    end
    foreach (tx_log[i]) begin
      if (tx_log[i].at == forced_at) begin
        fail($sformatf("%s: request %0d was taken in the cycle of the bad code", name, i));
      end
      if (kind == RequestData && tx_log[i].req == wrong_req) begin
        fail($sformatf("%s: the wrong request %0d was taken", name, i));
      end
    end
  endtask

  // Hold one rail of a two-rail tree's output, or of an input, at its
  // present value during fault-free traffic, and check that the tree, whose
  // pairs follow the phase, shows a non-code word that freezes the hub within
  // three cycles, or within one period of the slow phase for the state tree
  localparam int unsigned TreeFaultOps = 4;
  localparam int unsigned SlowPhaseCycles = 64;

  // The pair of the halted bit, which stays low in fault-free traffic
  localparam int unsigned StateHaltedPair = OpNumWidth + 1 + 2 * NumSlices;

  logic fault_rail;

  task automatic tree_fault(input int tree);
    pio_op_t ops[TreeFaultOps];
    longint forced_at;
    longint freeze_at;
    int limit;

    // The state tree follows the slow phase
    limit = (tree >= 2) ? SlowPhaseCycles + 3 : 3;
    start_case($sformatf("fault_tree_stuck_%0d", tree), 3'b111, 3'b000, 1'b1, 40);
    fault_expected = 1'b1;
    for (int i = 0; i < TreeFaultOps; i++) begin
      ops[i] = remote_write(8'h05, 32'h6000 + 32'(8 * i), {8{8'(i + 80)}}, 8'hFF);
      present_all(3'b111, ops[i], 1 + 4 * i);
    end

    // Inject at a negative edge, once the first op has been decided
    forced_at = -1;
    freeze_at = -1;
    for (int i = 0; i < 40 * TreeFaultOps; i++) begin
      @(negedge clk);
      if (forced_at < 0 && tx_log.size() >= 1) begin
        case (tree)
          0: begin
            fault_rail = u_dut.compare_z[0];
            force u_dut.compare_z[0] = fault_rail;
          end
          1: begin
            fault_rail = u_dut.decision_z[0];
            force u_dut.decision_z[0] = fault_rail;
          end
          2: begin
            fault_rail = u_dut.state_z[0];
            force u_dut.state_z[0] = fault_rail;
          end
          default: begin
            // An input rail of the state tree whose pair holds a steady value
            fault_rail = u_dut.state_rails[StateHaltedPair][0];
            force u_dut.state_rails[StateHaltedPair][0] = fault_rail;
          end
        endcase
        forced_at = cycle;
      end
      @(posedge clk);
      if (freeze && freeze_at < 0) begin
        freeze_at = cycle;
      end
    end
    release u_dut.compare_z[0];
    release u_dut.decision_z[0];
    release u_dut.state_z[0];
    release u_dut.state_rails[StateHaltedPair][0];

    // Report and judge
    $display("  tree %0d: rail held at %0d, freeze at +%0d", tree, forced_at,
             freeze_at - forced_at);
    if (forced_at < 0) begin
      fail($sformatf("tree %0d: the fault was not injected", tree));
    end else if (freeze_at < 0 || freeze_at - forced_at > limit) begin
      fail($sformatf("tree %0d: no freeze within %0d cycles of the stuck rail", tree, limit));
    end
  endtask

  // Break one checked input on one of its two lines while ops are voted, and
  // check that the freeze comes within the cycles of its check. A pair goes
  // to self-check unregistered, so it freezes two cycles after the fault.
  // Both parity checks of the configuration are registered, which adds a
  // cycle to their pair, and the first one goes through the fatal register,
  // which adds another.
  localparam int unsigned InputFaultOps = 6;
  localparam int unsigned PairFreezeCycles = 2;
  localparam int unsigned ParityFreezeCycles = 4;

  logic [NumSlices-1:0] fault_line;
  cfg_parity_t fault_check;

  task automatic input_fault(input string kind);
    pio_op_t ops[InputFaultOps];
    int forced_at;
    int freeze_at;
    int limit;
    int step;

    start_case({"fault_input_", kind}, 3'b111, 3'b000, 1'b1, 40);
    // Once the second core has gone its own way, the op-number folds of the
    // parity checks can raise the fatal flag as well
    fault_expected = 1'b1;
    fatal_expected = 1'b1;
    limit = PairFreezeCycles;
    if (kind == "cfg_tree") begin
      limit = PairFreezeCycles + 1;
    end else if (kind == "cfg_line") begin
      limit = ParityFreezeCycles;
    end
    for (int i = 0; i < InputFaultOps; i++) begin
      ops[i] = remote_write(8'h05, 32'h7000 + 32'(8 * i), {8{8'(i + 96)}}, 8'hFF);
      present_all(3'b111, ops[i], 1 + 4 * i);
    end

    // Inject at a negative edge once the first op has left, the valid line
    // while slice 1 offers an op
    forced_at = -1;
    freeze_at = -1;
    step = 0;
    for (int i = 0; i < 30 * InputFaultOps && step < 12; i++) begin
      @(negedge clk);
      if (forced_at >= 0) begin
        step++;
        if (freeze && freeze_at < 0) begin
          freeze_at = step;
        end
        if (step == limit + 2) begin
          release slice_if[1].valid_b;
          release member.live_n;
          release member.probation_n;
          release halt_in_b;
          release join_hold_b;
          release u_dut.cfg_error_b;
          cfg_parity_flip = '0;
        end
      end else if (tx_log.size() >= 1 && (kind != "valid" || drive_valid[1])) begin
        if (kind == "valid") begin
          force slice_if[1].valid_b = 1'b0;
        end else if (kind == "live") begin
          fault_line = ~live_q ^ 3'b100;
          force member.live_n = fault_line;
        end else if (kind == "probation") begin
          fault_line = ~probation_q ^ 3'b001;
          force member.probation_n = fault_line;
        end else if (kind == "halt") begin
          force halt_in_b = 1'b1;
        end else if (kind == "join_hold") begin
          force join_hold_b = 1'b1;
        end else if (kind == "cfg_line") begin
          cfg_parity_flip.skew_limit = 1'b1;
        end else begin
          fault_check = u_dut.cfg_error_b ^ 3'b010;
          force u_dut.cfg_error_b = fault_check;
        end
        forced_at = int'(cycle);
      end
    end

    // Report and judge
    $display("  input %s: broken at %0d, freeze after %0d cycles", kind, forced_at, freeze_at);
    if (forced_at < 0) begin
      fail($sformatf("input %s: the fault was not injected", kind));
    end else if (freeze_at < 0 || freeze_at > limit) begin
      fail($sformatf("input %s: no freeze within %0d cycles of the fault", kind, limit));
    end
  endtask

  // Break one ready line, or send one response, failure or allocation result
  // with bad parity, while writes execute, and check the freeze. A ready pair
  // freezes two cycles after the fault like the other pairs. A parity error
  // goes through the fatal register, and a response's or failure's through
  // the execution stage's input register before it.
  localparam int unsigned DoneFreezeCycles = 3;
  localparam int unsigned ResponseFreezeCycles = 4;

  task automatic exec_input_fault(input string kind);
    pio_op_t ops[InputFaultOps];
    int forced_at;
    int freeze_at;
    int limit;
    int step;

    start_case({"fault_exec_input_", kind}, 3'b111, 3'b000, 1'b1, 40);
    fault_expected = 1'b1;
    fatal_expected = 1'b1;
    limit = PairFreezeCycles;
    if (kind == "done_parity") begin
      limit = DoneFreezeCycles;
    end else if (kind == "rsp_parity" || kind == "fail_parity") begin
      limit = ResponseFreezeCycles;
    end
    for (int i = 0; i < InputFaultOps; i++) begin
      ops[i] = remote_write(8'h05, 32'h7400 + 32'(8 * i), {8{8'(i + 48)}}, 8'hFF);
      present_all(3'b111, ops[i], 1 + 4 * i);
    end

    // Inject at a negative edge once the first op has left, the request's
    // ready while no request is offered, so that only the pair sees it, and
    // a bad allocation result while one is shown
    forced_at = -1;
    freeze_at = -1;
    step = 0;
    for (int i = 0; i < 30 * InputFaultOps && step < 12; i++) begin
      @(negedge clk);
      if (forced_at >= 0) begin
        step++;
        if (freeze && freeze_at < 0) begin
          freeze_at = step;
        end
        if (step == 1) begin
          fabric_rsp.valid = 1'b0;
          fail1.valid = 1'b0;
        end
        if (step == limit + 2) begin
          release tx_ready_b;
          release local_ready_b;
          release rdval_ready_b;
          done_parity_flip = 1'b0;
          rsp_parity_flip = '0;
        end
      end else if (tx_log.size() >= 1 && (kind != "tx_ready" || !tx.valid) &&
                   (kind != "local_ready" || !local_if.req_valid) &&
                   (kind != "rdval_ready" || !rdval.valid) &&
                   (kind != "done_parity" || tx.done_valid)) begin
        if (kind == "tx_ready") begin
          force tx_ready_b = 1'b1;
        end else if (kind == "local_ready") begin
          force local_ready_b = 1'b1;
        end else if (kind == "rdval_ready") begin
          force rdval_ready_b = 1'b1;
        end else if (kind == "done_parity") begin
          done_parity_flip = 1'b1;
        end else if (kind == "rsp_parity") begin
          fabric_rsp.valid = 1'b1;
          fabric_rsp.node  = 8'h05;
          fabric_rsp.seq   = SeqWidth'(16'h5A5A);
          fabric_rsp.tag   = TagWidth'(3);
          fabric_rsp.len   = LenWidth'(8);
          fabric_rsp.data  = 64'h0123_4567_89AB_CDEF;
          fabric_rsp.err   = 1'b0;
          rsp_parity_flip  = 4'b0001;
        end else begin
          fail1.valid = 1'b1;
          fail1.seq = SeqWidth'(16'h5A5B);
          fail1.tag = TagWidth'(5);
          rsp_parity_flip = 4'b0100;
        end
        forced_at = int'(cycle);
      end
    end

    // Report and judge
    $display("  exec input %s: broken at %0d, freeze after %0d cycles", kind, forced_at,
             freeze_at);
    if (forced_at < 0) begin
      fail($sformatf("exec input %s: the fault was not injected", kind));
    end else if (freeze_at < 0 || freeze_at > limit) begin
      fail($sformatf("exec input %s: no freeze within %0d cycles of the fault", kind, limit));
    end
  endtask

  initial begin
    longint  start;
    longint  latency;
    pio_op_t op_a;
    pio_op_t op_b;
    pio_op_t op_c;
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    fabric_rsp.valid = 1'b0;
    fail0.valid = 1'b0;
    fail1.valid = 1'b0;
    fail2.valid = 1'b0;
    fail0.node = '0;
    fail1.node = '0;
    fail2.node = '0;
    fail0.len = '0;
    fail1.len = '0;
    fail2.len = '0;
    fail0.data = '0;
    fail1.data = '0;
    fail2.data = '0;
    fail0.err = 1'b1;
    fail1.err = 1'b1;
    fail2.err = 1'b1;
    drive_bad_parity = '0;
    halt_in_force = 1'b0;
    cfg_parity_flip = '0;
    done_parity_flip = 1'b0;
    rsp_parity_flip = '0;
    auto_respond = 1'b0;
    done_suppress = 1'b0;
    local_if.rsp_err = 1'b0;
    local_if.rsp_rdata = '0;

    // Let a wrong leader FIFO read execute a wrong op, which the majority checker must flag
    // before self-check halts the hub
    if ($test$plusargs("fault=majority")) begin
      keep_majority = 1'b1;
      voter_fault("read_select");
      rst_n = 1'b0;
      wait_cycles(2);
      if (errors == 0) $display("TEST PASSED tb_pio_voter");
      else $display("TEST FAILED tb_pio_voter (%0d errors)", errors);
      $finish;
    end

    // A leader write that lands in the wrong entry, which the majority checker
    // must see executed before self-check halts the hub
    if ($test$plusargs("fault=entry_write")) begin
      entry_fault();
      rst_n = 1'b0;
      wait_cycles(2);
      if (errors == 0) $display("TEST PASSED tb_pio_voter");
      else $display("TEST FAILED tb_pio_voter (%0d errors)", errors);
      $finish;
    end

    // A request of the first execution copy replaced while it is offered,
    // which the voter's hold check must see before self-check halts the hub
    if ($test$plusargs("fault=exec_load")) begin
      exec_fault();
      rst_n = 1'b0;
      wait_cycles(2);
      if (errors == 0) $display("TEST PASSED tb_pio_voter");
      else $display("TEST FAILED tb_pio_voter (%0d errors)", errors);
      $finish;
    end

    // A stored op bit of a leader FIFO entry stuck, in TMR and in DMR
    if ($test$plusargs("fault=stored_bit")) begin
      stored_fault(3'b111);
      stored_fault(3'b011);
      rst_n = 1'b0;
      wait_cycles(2);
      if (errors == 0) $display("TEST PASSED tb_pio_voter");
      else $display("TEST FAILED tb_pio_voter (%0d errors)", errors);
      $finish;
    end

    // A stale op shown again by an input stage in simplex, which the majority
    // check must see executed before self-check halts the hub
    if ($test$plusargs("fault=stage_hold")) begin
      stage_fault();
      rst_n = 1'b0;
      wait_cycles(2);
      if (errors == 0) $display("TEST PASSED tb_pio_voter");
      else $display("TEST FAILED tb_pio_voter (%0d errors)", errors);
      $finish;
    end

    // The first core's timer moved ahead
    if ($test$plusargs("fault=timer")) begin
      timer_fault();
      rst_n = 1'b0;
      wait_cycles(2);
      if (errors == 0) $display("TEST PASSED tb_pio_voter");
      else $display("TEST FAILED tb_pio_voter (%0d errors)", errors);
      $finish;
    end

    // A stale op shown again by the buffer of decided ops
    if ($test$plusargs("fault=decided_hold")) begin
      decided_fault();
      rst_n = 1'b0;
      wait_cycles(2);
      if (errors == 0) $display("TEST PASSED tb_pio_voter");
      else $display("TEST FAILED tb_pio_voter (%0d errors)", errors);
      $finish;
    end

    // A bad parity and a bad second flag on the decided op at the join logic
    if ($test$plusargs("fault=decided_code")) begin
      code_fault(1'b0);
      code_fault(1'b1);
      rst_n = 1'b0;
      wait_cycles(2);
      if (errors == 0) $display("TEST PASSED tb_pio_voter");
      else $display("TEST FAILED tb_pio_voter (%0d errors)", errors);
      $finish;
    end

    // A bad code on the packet request at the destination table
    if ($test$plusargs("fault=request_code")) begin
      request_fault(RequestData);
      request_fault(RequestParity);
      request_fault(RequestValid);
      rst_n = 1'b0;
      wait_cycles(2);
      if (errors == 0) $display("TEST PASSED tb_pio_voter");
      else $display("TEST FAILED tb_pio_voter (%0d errors)", errors);
      $finish;
    end

    // The vote-out's second copy differs at membership
    if ($test$plusargs("fault=voteout_copy")) begin
      copy_fault(1'b0);
      copy_fault(1'b1);
      rst_n = 1'b0;
      wait_cycles(2);
      if (errors == 0) $display("TEST PASSED tb_pio_voter");
      else $display("TEST FAILED tb_pio_voter (%0d errors)", errors);
      $finish;
    end

    // One line of each checked input broken
    if ($test$plusargs("fault=inputs")) begin
      input_fault("valid");
      input_fault("live");
      input_fault("probation");
      input_fault("halt");
      input_fault("join_hold");
      input_fault("cfg_line");
      input_fault("cfg_tree");
      rst_n = 1'b0;
      wait_cycles(2);
      if (errors == 0) $display("TEST PASSED tb_pio_voter");
      else $display("TEST FAILED tb_pio_voter (%0d errors)", errors);
      $finish;
    end

    // One ready line of each consumer broken, and one response, failure and
    // allocation result with bad parity
    if ($test$plusargs("fault=exec_inputs")) begin
      exec_input_fault("tx_ready");
      exec_input_fault("local_ready");
      exec_input_fault("rdval_ready");
      exec_input_fault("done_parity");
      exec_input_fault("rsp_parity");
      exec_input_fault("fail_parity");
      rst_n = 1'b0;
      wait_cycles(2);
      if (errors == 0) $display("TEST PASSED tb_pio_voter");
      else $display("TEST FAILED tb_pio_voter (%0d errors)", errors);
      $finish;
    end

    // One rail of each voter tree's output stuck during fault-free traffic
    if ($test$plusargs("fault=tree_stuck")) begin
      for (int tree = 0; tree <= VoterRails; tree++) begin
        tree_fault(tree);
      end
      rst_n = 1'b0;
      wait_cycles(2);
      if (errors == 0) $display("TEST PASSED tb_pio_voter");
      else $display("TEST FAILED tb_pio_voter (%0d errors)", errors);
      $finish;
    end

    // Three live, all agree, and the latency
    start_case("tmr_agree_latency", 3'b111, 3'b000, 1'b1, 64);
    op_a = remote_write(8'h05, 32'h0080_1000, DataA, 8'hFF);
    present_all(3'b111, op_a, 2);
    wait_cycles(20);
    expect_tx_count(1);
    expect_tx(0, PKT_WRITE, 8'h05, 32'h0080_1000, 8, DataA);
    expect_voteouts('0, VO_MISCOMPARE);
    expect_halt(1'b0);
    latency = tx_log[0].at - first_valid[2];
    $display("  voter latency %0d cycles from the last slice's op to the accepted request",
             latency);
    if (latency > 4) begin
      fail($sformatf("voter latency %0d above 4", latency));
    end

    // Partial strobes, a skewed last slice, and the interrupt region
    start_case("tmr_partial_strobes", 3'b111, 3'b000, 1'b1, 64);
    op_a = remote_write(8'h21, 32'h0100_0000, DataA, 8'h0C);
    op_b = remote_irq(8'h22, 32'h0180_0010, DataB, 8'hF0);
    present(0, op_a, 1);
    present(1, op_a, 3);
    present(2, op_a, 9);
    present(0, op_b, 1);
    present(1, op_b, 3);
    present(2, op_b, 9);
    wait_cycles(30);
    expect_tx_count(2);
    expect_tx(0, PKT_WRITE, 8'h21, 32'h0100_0002, 2, DataA >> 16);
    expect_tx(1, PKT_INTERRUPT, 8'h22, 32'h0180_0014, 4, DataB >> 32);
    expect_voteouts('0, VO_MISCOMPARE);
    if (tx_log.size() == 2 && tx_log[0].at - first_valid[2] > 8) begin
      fail("second op was not held only for the lagging slice");
    end

    // Unstrobed bytes and the ID are not compared
    start_case("tmr_unstrobed_differ", 3'b111, 3'b000, 1'b1, 64);
    op_a = remote_write(8'h05, 32'h10, DataA, 8'h0F);
    op_b = op_a;
    op_b.data[63:32] = 32'hDEAD_BEEF;
    op_b.id = 4'd9;
    present(0, op_a, 1);
    present(1, op_b, 1);
    present(2, op_a, 4);
    wait_cycles(20);
    expect_tx_count(1);
    expect_voteouts('0, VO_MISCOMPARE);

    // Three live, the third differs
    start_case("tmr_third_differs", 3'b111, 3'b000, 1'b1, 64);
    op_a = remote_write(8'h05, 32'h1000, DataA, 8'hFF);
    op_b = remote_write(8'h05, 32'h1000, DataB, 8'hFF);
    present(0, op_a, 1);
    present(1, op_a, 1);
    present(2, op_b, 3);
    wait_cycles(20);
    expect_tx_count(1);
    expect_tx(0, PKT_WRITE, 8'h05, 32'h1000, 8, DataA);
    expect_voteouts(3'b100, VO_MISCOMPARE);

    // Three live, the leader differs and later ops continue
    start_case("tmr_leader_differs", 3'b111, 3'b000, 1'b1, 64);
    op_a = remote_write(8'h05, 32'h1000, DataA, 8'hFF);
    op_b = remote_write(8'h05, 32'h1000, DataB, 8'hFF);
    op_c = remote_write(8'h06, 32'h2000, DataC, 8'hFF);
    present(0, op_b, 1);
    present(0, op_c, 1);
    present(0, op_c, 1);
    present(1, op_a, 6);
    present(2, op_a, 9);
    present(1, op_c, 6);
    present(2, op_c, 9);
    present(1, op_c, 6);
    present(2, op_c, 9);
    wait_cycles(40);
    expect_tx_count(3);
    expect_tx(0, PKT_WRITE, 8'h05, 32'h1000, 8, DataA);
    expect_tx(1, PKT_WRITE, 8'h06, 32'h2000, 8, DataC);
    expect_tx(2, PKT_WRITE, 8'h06, 32'h2000, 8, DataC);
    expect_voteouts(3'b001, VO_MISCOMPARE);
    expect_halt(1'b0);

    // Three live, a changed strobe and a changed error flag also differ
    start_case("tmr_fields_differ", 3'b111, 3'b000, 1'b1, 64);
    op_a = remote_write(8'h05, 32'h1000, DataA, 8'hFF);
    op_b = op_a;
    op_b.err = 1'b1;
    op_c = op_a;
    op_c.strb = 8'h0F;
    present(0, op_a, 1);
    present(1, op_a, 1);
    present(2, op_b, 1);
    present(0, op_a, 1);
    present(1, op_a, 1);
    wait_cycles(20);
    expect_voteouts(3'b100, VO_MISCOMPARE);
    start_case("tmr_strobe_differs", 3'b111, 3'b000, 1'b1, 64);
    present(0, op_c, 1);
    present(1, op_a, 1);
    present(2, op_a, 1);
    wait_cycles(20);
    expect_tx_count(1);
    expect_voteouts(3'b001, VO_MISCOMPARE);

    // Three live, the third absent
    start_case("tmr_third_absent", 3'b111, 3'b000, 1'b1, 50);
    op_a = remote_write(8'h05, 32'h1000, DataA, 8'hFF);
    present(0, op_a, 1);
    present(1, op_a, 1);
    wait_cycles(45);
    expect_tx_count(0);
    wait_cycles(30);
    expect_tx_count(1);
    expect_voteouts(3'b100, VO_SKEW);
    if (tx_log.size() == 1 && (tx_log[0].at - first_valid[0] < 50 ||
                               tx_log[0].at - first_valid[0] > 50 + 2 + 4)) begin
      fail($sformatf("timeout execution at %0d cycles", tx_log[0].at - first_valid[0]));
    end

    // Three live, all differ
    start_case("tmr_all_differ", 3'b111, 3'b000, 1'b1, 50);
    present(0, remote_write(8'h05, 32'h1000, DataA, 8'hFF), 1);
    present(1, remote_write(8'h05, 32'h1000, DataB, 8'hFF), 2);
    present(2, remote_write(8'h05, 32'h1000, DataC, 8'hFF), 3);
    wait_cycles(20);
    expect_tx_count(0);
    expect_halt(1'b1);
    expect_voteouts('0, VO_MISCOMPARE);

    // Three live, two differ and the third is absent
    start_case("tmr_two_differ_absent_probation", 3'b111, 3'b010, 1'b1, 40);
    present(0, remote_write(8'h05, 32'h1000, DataA, 8'hFF), 1);
    present(1, remote_write(8'h05, 32'h1000, DataB, 8'hFF), 2);
    wait_cycles(60);
    expect_tx_count(1);
    expect_tx(0, PKT_WRITE, 8'h05, 32'h1000, 8, DataA);
    expect_voteout_mask(3'b110);
    expect_slice_voteout(1, VO_MISCOMPARE);
    expect_slice_voteout(2, VO_SKEW);
    expect_halt(1'b0);

    start_case("tmr_two_differ_absent_no_probation", 3'b111, 3'b000, 1'b1, 40);
    present(0, remote_write(8'h05, 32'h1000, DataA, 8'hFF), 1);
    present(1, remote_write(8'h05, 32'h1000, DataB, 8'hFF), 2);
    wait_cycles(60);
    expect_tx_count(0);
    expect_halt(1'b1);
    expect_voteout_mask('0);
    expect_events(EVT_SKEW_TIMEOUT, 1);
    expect_events(EVT_MISCOMPARE, 1);

    // Each slice voted out keeps its own reason and event
    start_case("tmr_absent_and_differ_reasons", 3'b111, 3'b010, 1'b1, 100);
    present(0, remote_write(8'h05, 32'h1000, DataA, 8'hFF), 1);
    present(1, remote_write(8'h05, 32'h1000, DataB, 8'hFF), 1);
    wait_cycles(140);
    expect_tx_count(1);
    expect_tx(0, PKT_WRITE, 8'h05, 32'h1000, 8, DataA);
    expect_voteout_mask(3'b110);
    expect_slice_voteout(1, VO_MISCOMPARE);
    expect_slice_voteout(2, VO_SKEW);
    expect_events(EVT_SKEW_TIMEOUT, 1);
    expect_events(EVT_MISCOMPARE, 1);
    expect_event_slices(EVT_SKEW_TIMEOUT, 3'b100);
    expect_event_slices(EVT_MISCOMPARE, 3'b010);
    expect_halt(1'b0);

    start_case("tmr_two_absent_reasons", 3'b111, 3'b000, 1'b1, 100);
    op_a = remote_write(8'h05, 32'h1000, DataA, 8'hFF);
    present(0, op_a, 1);
    wait_cycles(140);
    expect_tx_count(0);
    expect_voteout_mask(3'b001);
    expect_slice_voteout(0, VO_SKEW);
    expect_events(EVT_SKEW_TIMEOUT, 1);
    expect_events(EVT_MISCOMPARE, 0);
    expect_event_slices(EVT_SKEW_TIMEOUT, 3'b001);
    present(1, op_a, 1);
    present(2, op_a, 5);
    wait_cycles(20);
    expect_tx_count(1);
    expect_tx(0, PKT_WRITE, 8'h05, 32'h1000, 8, DataA);
    expect_events(EVT_SKEW_TIMEOUT, 1);
    expect_events(EVT_MISCOMPARE, 0);
    expect_halt(1'b0);

    // Three live, one presenter and two absent
    start_case("tmr_one_presenter", 3'b111, 3'b000, 1'b1, 40);
    op_a = remote_write(8'h05, 32'h1000, DataA, 8'hFF);
    op_b = remote_write(8'h07, 32'h3000, DataB, 8'hFF);
    present(0, op_a, 1);
    present(0, op_b, 1);
    wait_cycles(60);
    expect_tx_count(0);
    expect_voteouts(3'b001, VO_SKEW);
    present(1, op_b, 1);
    present(2, op_b, 5);
    wait_cycles(20);
    expect_tx_count(1);
    expect_tx(0, PKT_WRITE, 8'h07, 32'h3000, 8, DataB);
    expect_halt(1'b0);

    // Two live, agree and differ
    start_case("dmr_agree", 3'b011, 3'b000, 1'b1, 40);
    op_a = remote_write(8'h05, 32'h1000, DataA, 8'hFF);
    present(0, op_a, 1);
    present(1, op_a, 7);
    present(2, remote_write(8'h09, 32'h1000, DataC, 8'hFF), 1);
    wait_cycles(20);
    expect_tx_count(1);
    expect_voteouts('0, VO_MISCOMPARE);
    if (slice_queue[2].size() != 0) begin
      fail("op of a slice that is not live was not taken");
    end

    start_case("dmr_differ_follower_probation", 3'b011, 3'b010, 1'b1, 40);
    present(0, remote_write(8'h05, 32'h1000, DataA, 8'hFF), 1);
    present(1, remote_write(8'h05, 32'h1000, DataB, 8'hFF), 4);
    wait_cycles(20);
    expect_tx_count(1);
    expect_tx(0, PKT_WRITE, 8'h05, 32'h1000, 8, DataA);
    expect_voteouts(3'b010, VO_MISCOMPARE);

    start_case("dmr_differ_leader_probation", 3'b011, 3'b001, 1'b1, 40);
    present(0, remote_write(8'h05, 32'h1000, DataA, 8'hFF), 1);
    present(0, remote_write(8'h05, 32'h1008, DataA, 8'hFF), 1);
    present(1, remote_write(8'h05, 32'h1000, DataB, 8'hFF), 4);
    present(1, remote_write(8'h05, 32'h1010, DataC, 8'hFF), 4);
    wait_cycles(30);
    expect_tx_count(2);
    expect_tx(0, PKT_WRITE, 8'h05, 32'h1000, 8, DataB);
    expect_tx(1, PKT_WRITE, 8'h05, 32'h1010, 8, DataC);
    expect_voteouts(3'b001, VO_MISCOMPARE);
    expect_halt(1'b0);

    start_case("dmr_differ_no_probation", 3'b011, 3'b000, 1'b1, 40);
    present(0, remote_write(8'h05, 32'h1000, DataA, 8'hFF), 1);
    present(1, remote_write(8'h05, 32'h1000, DataB, 8'hFF), 4);
    wait_cycles(20);
    expect_tx_count(0);
    expect_halt(1'b1);

    start_case("dmr_differ_both_probation", 3'b110, 3'b110, 1'b1, 40);
    present(1, remote_write(8'h05, 32'h1000, DataA, 8'hFF), 1);
    present(2, remote_write(8'h05, 32'h1000, DataB, 8'hFF), 4);
    wait_cycles(20);
    expect_tx_count(0);
    expect_halt(1'b1);

    start_case("dmr_differ_policy", 3'b011, 3'b010, 1'b0, 40);
    present(0, remote_write(8'h05, 32'h1000, DataA, 8'hFF), 1);
    present(1, remote_write(8'h05, 32'h1000, DataB, 8'hFF), 4);
    wait_cycles(20);
    expect_tx_count(0);
    expect_halt(1'b1);

    // Two live, one absent
    start_case("dmr_absent_probation_absent", 3'b101, 3'b100, 1'b1, 40);
    present(0, remote_write(8'h05, 32'h1000, DataA, 8'hFF), 1);
    wait_cycles(60);
    expect_tx_count(1);
    expect_voteouts(3'b100, VO_SKEW);

    start_case("dmr_absent_probation_presenter", 3'b101, 3'b001, 1'b1, 40);
    op_b = remote_write(8'h0B, 32'h4000, DataB, 8'hFF);
    present(0, remote_write(8'h05, 32'h1000, DataA, 8'hFF), 1);
    wait_cycles(60);
    expect_tx_count(0);
    expect_voteouts(3'b001, VO_SKEW);
    present(2, op_b, 1);
    wait_cycles(20);
    expect_tx_count(1);
    expect_tx(0, PKT_WRITE, 8'h0B, 32'h4000, 8, DataB);

    start_case("dmr_absent_no_probation", 3'b101, 3'b000, 1'b1, 40);
    present(0, remote_write(8'h05, 32'h1000, DataA, 8'hFF), 1);
    wait_cycles(60);
    expect_tx_count(0);
    expect_halt(1'b1);

    // A halt for an absent copy reports the skew timeout
    start_case("dmr_absent_halt_event", 3'b011, 3'b000, 1'b1, 100);
    present(0, remote_write(8'h05, 32'h1000, DataA, 8'hFF), 1);
    wait_cycles(140);
    expect_tx_count(0);
    expect_halt(1'b1);
    expect_voteout_mask('0);
    expect_events(EVT_SKEW_TIMEOUT, 1);
    expect_events(EVT_MISCOMPARE, 0);

    start_case("dmr_absent_policy_event", 3'b101, 3'b100, 1'b0, 40);
    present(0, remote_write(8'h05, 32'h1000, DataA, 8'hFF), 1);
    wait_cycles(60);
    expect_tx_count(0);
    expect_halt(1'b1);
    expect_voteout_mask('0);
    expect_events(EVT_SKEW_TIMEOUT, 1);
    expect_events(EVT_MISCOMPARE, 0);

    // One live
    start_case("simplex", 3'b010, 3'b000, 1'b0, 20);
    present(1, remote_write(8'h05, 32'h1000, DataA, 8'hFF), 1);
    present(1, remote_write(8'h05, 32'h1008, DataB, 8'hFF), 200);
    present(0, remote_write(8'h05, 32'h1000, DataC, 8'hFF), 1);
    wait_cycles(240);
    expect_tx_count(2);
    expect_voteouts('0, VO_MISCOMPARE);
    expect_halt(1'b0);

    // Skew up to the limit and past it
    start_case("skew_within", 3'b111, 3'b000, 1'b1, 100);
    op_a = remote_write(8'h05, 32'h1000, DataA, 8'hFF);
    present(0, op_a, 1);
    present(1, op_a, 50);
    present(2, op_a, 1 + 100);
    wait_cycles(130);
    expect_tx_count(1);
    expect_voteouts('0, VO_MISCOMPARE);

    start_case("skew_past", 3'b111, 3'b000, 1'b1, 100);
    present(0, op_a, 1);
    present(1, op_a, 50);
    present(2, op_a, 1 + 103);
    wait_cycles(130);
    expect_tx_count(1);
    expect_voteouts(3'b100, VO_SKEW);

    start_case("skew_one_ms_within", 3'b111, 3'b000, 1'b1, 450_000);
    present(0, op_a, 1);
    present(1, op_a, 1);
    present(2, op_a, 1 + 450_000);
    wait_cycles(450_020);
    expect_tx_count(1);
    expect_voteouts('0, VO_MISCOMPARE);

    start_case("skew_one_ms_past", 3'b111, 3'b000, 1'b1, 450_000);
    present(0, op_a, 1);
    present(1, op_a, 1);
    wait_cycles(449_990);
    expect_tx_count(0);
    wait_cycles(30);
    expect_tx_count(1);
    expect_voteouts(3'b100, VO_SKEW);

    // Invalid ops
    start_case("invalid_ops", 3'b111, 3'b000, 1'b1, 40);
    op_a = remote_write(8'h05, 32'h1000, DataA, 8'hFF);
    op_a.err = 1'b1;
    op_b = remote_read(8'h05, 32'h1000, 3'd3);
    op_b.err = 1'b1;
    present_all(3'b111, op_a, 1);
    present_all(3'b111, op_b, 1);
    wait_cycles(20);
    expect_tx_count(0);
    if (rdval_log.size() != 1 || !rdval_log[0].op.err || rdval_log[0].op.kind != INB_RDVAL ||
        rdval_log[0].op.data != '0) begin
      fail("invalid read was not answered with an error read value");
    end
    expect_voteouts('0, VO_MISCOMPARE);

    // Invalid writes that differ only in strobes and data agree
    start_case("invalid_write_data", 3'b111, 3'b000, 1'b1, 40);
    op_a = remote_write(8'h05, 32'h1000, DataA, 8'hFF);
    op_a.err = 1'b1;
    present(0, op_a, 1);
    op_a.data = DataB;
    present(1, op_a, 2);
    op_a.data = DataC;
    op_a.strb = 8'h0F;
    present(2, op_a, 3);
    present_all(3'b111, remote_write(8'h05, 32'h2000, DataA, 8'hFF), 4);
    wait_cycles(20);
    expect_voteouts('0, VO_MISCOMPARE);
    expect_events(EVT_MISCOMPARE, 0);
    expect_tx_count(1);
    expect_halt(1'b0);

    // Remote read with a response
    start_case("remote_read_response", 3'b111, 3'b000, 1'b1, 40);
    op_a = remote_read(8'h07, 32'h0000_2004, 3'd2);
    op_b = remote_write(8'h07, 32'h0000_3000, DataB, 8'hFF);
    present_all(3'b111, op_a, 1);
    present_all(3'b111, op_b, 3);
    wait_cycles(15);
    expect_tx_count(1);
    expect_tx(0, PKT_READ_REQ, 8'h07, 32'h0000_2004, 4, '0);
    if (!read_allocated) begin
      fail("read was not allocated");
    end
    drive_response(8'h07, read_seq + 1, read_tag, 10'd4, 64'h1111_2222_3333_4444, 1'b0);
    drive_response(8'h08, read_seq, read_tag, 10'd4, 64'h1111_2222_3333_4444, 1'b0);
    wait_cycles(5);
    expect_tx_count(1);
    if (rdval_log.size() != 0) begin
      fail("read value pushed for a response that does not match");
    end
    expect_events(EVT_RX_DROP, 2);
    drive_response(8'h07, read_seq, read_tag, 10'd4, 64'hFFFF_FFFF_DDCC_BBAA, 1'b0);
    wait_cycles(10);
    expect_events(EVT_RX_DROP, 2);
    if (rdval_log.size() != 1 || rdval_log[0].op.err ||
        rdval_log[0].op.data != 128'h0000_0000_0000_0000_DDCC_BBAA_0000_0000 ||
        rdval_log[0].op.len != 10'd4) begin
      fail("read value wrong");
    end
    foreach (evt_log[i]) begin
      if (evt_log[i].code == EVT_PIO_READ_FAIL) begin
        fail("read failure event for a read that succeeded");
      end
    end
    expect_tx_count(2);
    expect_tx(1, PKT_WRITE, 8'h07, 32'h0000_3000, 8, DataB);
    if (tx_log.size() == 2 && rdval_log.size() == 1 && tx_log[1].at <= rdval_log[0].at) begin
      fail("write after the read did not wait for the read value");
    end

    // Repeat the response once it has been taken
    drive_response(8'h07, read_seq, read_tag, 10'd4, 64'hFFFF_FFFF_DDCC_BBAA, 1'b0);
    wait_cycles(5);
    if (rdval_log.size() != 1) begin
      fail("a repeated response gave a second read value");
    end
    expect_events(EVT_RX_DROP, 3);
    expect_events(EVT_PIO_READ_FAIL, 0);

    start_case("remote_read_failure", 3'b111, 3'b000, 1'b1, 40);
    present_all(3'b111, op_a, 1);
    wait_cycles(15);
    drive_failure(1, read_seq, read_tag);
    wait_cycles(5);
    if (rdval_log.size() != 1 || !rdval_log[0].op.err) begin
      fail("failed read did not give an error read value");
    end

    start_case("remote_read_refused", 3'b111, 3'b000, 1'b1, 40);
    present_all(3'b111, op_a, 1);
    wait_cycles(15);
    drive_failure(2, read_seq, read_tag);
    wait_cycles(5);
    if (rdval_log.size() != 1 || !rdval_log[0].op.err) begin
      fail("read refused by the destination table did not give an error read value");
    end

    start_case("remote_read_error_response", 3'b111, 3'b000, 1'b1, 40);
    present_all(3'b111, op_a, 1);
    wait_cycles(15);
    drive_response(8'h07, read_seq, read_tag, 10'd0, 64'h1234, 1'b1);
    wait_cycles(5);
    if (rdval_log.size() != 1 || !rdval_log[0].op.err || rdval_log[0].op.data != '0) begin
      fail("error response did not give an error read value");
    end

    start_case("remote_read_timeout", 3'b111, 3'b000, 1'b1, 40);
    cfg.pio_read_timeout = 20'd300;
    present_all(3'b111, op_a, 1);
    wait_cycles(250);
    if (rdval_log.size() != 0) begin
      fail("read timed out early");
    end
    wait_cycles(80);
    if (rdval_log.size() != 1 || !rdval_log[0].op.err) begin
      fail("read did not time out");
    end
    begin
      bit found;
      found = 1'b0;
      foreach (evt_log[i]) begin
        found |= evt_log[i].code == EVT_PIO_READ_FAIL;
      end
      if (!found) begin
        fail("no read failure event");
      end
    end

    // A response that arrives after its read timed out
    start_case("remote_read_late", 3'b111, 3'b000, 1'b1, 40);
    cfg.pio_read_timeout = 20'd300;
    present_all(3'b111, op_a, 1);
    wait_cycles(340);
    if (rdval_log.size() != 1 || !rdval_log[0].op.err) begin
      fail("read did not time out");
    end
    expect_events(EVT_RX_DROP, 0);
    wait_cycles(150);
    drive_response(8'h07, read_seq, read_tag, 10'd4, 64'h1234_5678, 1'b0);
    wait_cycles(6);
    if (rdval_log.size() != 1) begin
      fail("late response gave a read value");
    end
    expect_events(EVT_PIO_READ_FAIL, 1);
    expect_events(EVT_RX_DROP, 1);
    foreach (evt_log[i]) begin
      if (evt_log[i].code == EVT_RX_DROP && evt_log[i].info != 24'h000007) begin
        fail($sformatf("discard event info %h", evt_log[i].info));
      end
    end

    // Responses longer and shorter than a 2-byte read, then a good one
    start_case("remote_read_length", 3'b111, 3'b000, 1'b1, 40);
    op_c = remote_read(8'h07, 32'h0000_2006, 3'd1);
    for (int length = 3; length >= 1; length--) begin
      present_all(3'b111, op_c, 1);
      wait_cycles(15);
      drive_response(8'h07, read_seq, read_tag, LenWidth'(length), 64'h00CC_BBAA, 1'b0);
      wait_cycles(5);
    end
    expect_tx_count(3);
    expect_tx(0, PKT_READ_REQ, 8'h07, 32'h0000_2006, 2, '0);
    if (rdval_log.size() != 3) begin
      fail($sformatf("%0d read values, expected 3", rdval_log.size()));
    end else begin
      if (!rdval_log[0].op.err || rdval_log[0].op.data != '0) begin
        fail("a response longer than the read was not an error");
      end
      if (rdval_log[1].op.err || rdval_log[1].op.data != 128'h0000_0000_0000_0000_BBAA_0000_0000_0000) begin
        fail("a response of the read's length was not taken");
      end
      if (!rdval_log[2].op.err || rdval_log[2].op.data != '0) begin
        fail("a response shorter than the read was not an error");
      end
    end
    expect_events(EVT_PIO_READ_FAIL, 2);
    expect_events(EVT_RX_DROP, 0);

    // Discards back to back while a read failure and a miscompare take the event slot
    start_case("discard_burst", 3'b111, 3'b000, 1'b1, 40);
    present_all(3'b111, op_a, 1);
    wait_cycles(15);
    op_c = remote_write(8'h05, 32'h0000_4000, DataC, 8'hFF);
    present_all(3'b011, op_c, 1);
    op_c.data = ~DataC;
    present(2, op_c, 1);
    fork
      drive_failure(1, read_seq, read_tag);
      drive_stale_burst(8'h09, 10);
    join
    wait_cycles(20);
    if (rdval_log.size() != 1 || !rdval_log[0].op.err) begin
      fail("failed read did not give an error read value");
    end
    expect_events(EVT_PIO_READ_FAIL, 1);
    expect_events(EVT_MISCOMPARE, 1);
    expect_events(EVT_RX_DROP, 10);
    expect_voteouts(3'b100, VO_MISCOMPARE);

    start_case("remote_read_no_allocation", 3'b111, 3'b000, 1'b1, 40);
    cfg.pio_read_timeout = 20'd100;
    done_suppress = 1'b1;
    present_all(3'b111, op_a, 1);
    wait_cycles(130);
    if (rdval_log.size() != 1 || !rdval_log[0].op.err) begin
      fail("read without an allocation result did not time out");
    end
    done_suppress = 1'b0;

    // Hub registers
    start_case("local_access", 3'b111, 3'b000, 1'b1, 40);
    present_all(3'b111, local_access(1'b1, 12'h008, DataA, 8'hF0), 1);
    present_all(3'b111, local_access(1'b0, 12'h008, '0, '0), 1);
    present_all(3'b111, local_access(1'b0, 12'h800, '0, '0), 1);
    wait_cycles(30);
    expect_tx_count(0);
    if (local_log.size() != 3 || !local_log[0].write || local_log[0].addr != 12'h008 ||
        local_log[0].wdata != DataA || local_log[0].strb != 8'hF0 || local_log[1].write) begin
      fail("hub register accesses wrong");
    end
    if (rdval_log.size() != 2 || rdval_log[0].op.err || rdval_log[0].op.data[63:48] != 16'h5A5A ||
        !rdval_log[1].op.err) begin
      fail("hub register read values wrong");
    end

    // Rendezvous writes with each slice's own data
    start_case("rendezvous_write", 3'b111, 3'b000, 1'b1, 40);
    present(0, local_access(1'b1, 12'h118, DataA, 8'hFF), 1);
    present(1, local_access(1'b1, 12'h118, DataB, 8'hFF), 3);
    present(2, local_access(1'b1, 12'h118, DataC, 8'hFF), 5);
    present_all(3'b111, local_access(1'b1, 12'h008, DataA, 8'hFF), 6);
    wait_cycles(30);
    expect_voteouts('0, VO_MISCOMPARE);
    if (local_log.size() != 2 || local_log[0].addr != 12'h118 ||
        local_log[0].slice_wdata[0] != DataA || local_log[0].slice_wdata[1] != DataB ||
        local_log[0].slice_wdata[2] != DataC) begin
      fail("rendezvous write did not carry each slice's data");
    end

    // Back-to-back ops at full rate
    start_case("full_rate", 3'b111, 3'b000, 1'b1, 64);
    for (int i = 0; i < 64; i++) begin
      present_all(3'b111, remote_write(8'h05, 32'h1000 + 32'(8 * i), 64'(i), 8'hFF), 1);
    end
    wait_cycles(100);
    expect_tx_count(64);
    for (int i = 0; i < 64 && i < tx_log.size(); i++) begin
      expect_tx(i, PKT_WRITE, 8'h05, 32'h1000 + 32'(8 * i), 8, 64'(i));
    end
    if (tx_log.size() == 64) begin
      $display("  64 ops in %0d cycles", tx_log[63].at - tx_log[0].at + 1);
      if (tx_log[63].at - tx_log[0].at + 1 > 66) begin
        fail("ops did not run at full rate");
      end
    end

    // Random skew and backpressure
    start_case("random_skew", 3'b111, 3'b000, 1'b1, 200);
    tx_ready_random = 1'b1;
    for (int i = 0; i < 200; i++) begin
      for (int s = 0; s < NumSlices; s++) begin
        present(s, remote_write(8'h05, 32'h1000 + 32'(8 * i), 64'(i * 7), 8'hFF),
                longint'($urandom_range(0, 40) + 2 * i));
      end
    end
    wait_cycles(1200);
    expect_tx_count(200);
    for (int i = 0; i < 200 && i < tx_log.size(); i++) begin
      expect_tx(i, PKT_WRITE, 8'h05, 32'h1000 + 32'(8 * i), 8, 64'(i * 7));
    end
    expect_voteouts('0, VO_MISCOMPARE);

    // Random programs with one faulty slice
    for (int iteration = 0; iteration < 48; iteration++) begin
      pio_op_t plan[$];
      tx_req_t want_tx[$];
      local_rec_t want_local[$];
      inb_op_t want_rdval[$];
      logic [NumSlices-1:0] live;
      int faulty;
      int fault_at;
      bit absent;
      int count;
      longint when[NumSlices];
      count = 20 + $urandom_range(0, 20);
      faulty = $urandom_range(0, 2);
      fault_at = $urandom_range(0, count - 1);
      absent = $urandom_range(0, 1);
      live = 3'b111;
      if (iteration % 2 == 1) begin
        live = 3'b111 & ~(3'b001 << ((faulty + 1 + $urandom_range(0, 1)) % 3));
      end
      start_case($sformatf(
                 "random_fault_%0d live %b slice %0d op %0d %s",
                 iteration,
                 live,
                 faulty,
                 fault_at,
                 absent ? "absent" : "differs"
                 ), live, 3'b001 << faulty, 1'b1, 300);
      tx_ready_random = iteration % 4 >= 2;
      auto_respond = 1'b1;
      plan.delete();
      want_tx.delete();
      want_local.delete();
      want_rdval.delete();

      // Build the program and what it must produce
      for (int i = 0; i < count; i++) begin
        int size;
        int lane;
        int kind;
        pio_op_t op;
        tx_req_t req;
        local_rec_t access;
        inb_op_t value;
        size = 1 << $urandom_range(0, 3);
        lane = size * $urandom_range(0, 8 / size - 1);
        kind = $urandom_range(0, 19);
        req = '0;
        value = '0;
        value.kind = INB_RDVAL;
        value.len = LenWidth'(size);
        op = remote_write(
            8'($urandom_range(
                1, 20
            )),
            32'($urandom()) & ~32'h7,
            {
              $urandom(), $urandom()
            },
            8'(((1 << size) - 1) << lane)
        );
        if (kind < 10 || kind == 10) begin
          if (kind == 10) begin
            op.addr[47:46] = 2'b11;
          end
          req.ptype = (kind == 10) ? PKT_INTERRUPT : PKT_WRITE;
          req.dst   = op.addr[39:32];
          req.addr  = {op.addr[31:3], 3'(lane)};
          req.len   = LenWidth'(size);
          req.data  = op.data >> (8 * lane);
          want_tx.push_back(req);
        end else if (kind < 14) begin
          op = remote_read(8'($urandom_range(1, 20)), (32'($urandom()) & ~32'h7) | 32'(lane),
                           3'($clog2(size)));
          req.ptype = PKT_READ_REQ;
          req.dst = op.addr[39:32];
          req.addr = op.addr[31:0];
          req.len = LenWidth'(size);
          want_tx.push_back(req);
          value.data[63:0] = ({op.addr[31:0], ~op.addr[31:0]} &
                              ((size == 8) ? '1 : ((64'd1 << (8 * size)) - 1))) << (8 * lane);
          want_rdval.push_back(value);
        end else if (kind < 16) begin
          op = local_access(
              1'b1,
              $urandom_range(
                  0, 1
              ) ? 12'h008 : 12'h100 + 12'(8 * $urandom_range(
                  0, 3
              )),
              {
                $urandom(), $urandom()
              },
              8'hFF
          );
          access = '{
              write: 1'b1,
              addr: op.addr[11:0],
              wdata: op.data,
              strb: op.strb,
              slice_wdata: '0
          };
          for (int t = 0; t < NumSlices; t++) begin
            access.slice_wdata[t] = op.data;
            if (op.addr[11:8] == 4'h1) begin
              access.slice_wdata[t] = (live[t] && !(t == faulty && i >= fault_at)) ?
                  op.data ^ (64'h0101_0101_0101_0101 * (t + 1)) : '0;
            end
          end
          want_local.push_back(access);
        end else if (kind < 18) begin
          op = local_access(1'b0, 12'h008 + 12'(8 * $urandom_range(0, 3)), '0, '0);
          access = '{write: 1'b0, addr: op.addr[11:0], wdata: '0, strb: '0, slice_wdata: '0};
          want_local.push_back(access);
          value.len = LenWidth'(8);
          value.data[63:0] = 64'h5A5A_0000_0000_0000 | 64'(op.addr[11:0]);
          want_rdval.push_back(value);
        end else begin
          op.err   = 1'b1;
          op.write = kind == 18;
          if (!op.write) begin
            op.strb   = '0;
            op.data   = '0;
            value.err = 1'b1;
            value.len = LenWidth'(8);
            want_rdval.push_back(value);
          end
        end
        plan.push_back(op);
      end

      // Present it from each slice with its own timing
      for (int t = 0; t < NumSlices; t++) begin
        when[t] = 1 + $urandom_range(0, 30);
      end
      for (int i = 0; i < count; i++) begin
        for (int t = 0; t < NumSlices; t++) begin
          pio_op_t op;
          when[t] += $urandom_range(0, 4);
          op = plan[i];
          if (op.write && op.addr[47:46] == 2'b00 && op.addr[11:8] == 4'h1) begin
            op.data = op.data ^ (64'h0101_0101_0101_0101 * (t + 1));
          end
          if (t == faulty && i >= fault_at && absent) begin
            continue;
          end
          if (t == faulty && i == fault_at) begin
            op.addr[3] = !op.addr[3];
          end
          present(t, op, when[t]);
        end
      end
      for (
          int i = 0;
          i < 6000 && (tx_log.size() < want_tx.size() ||
                                   local_log.size() < want_local.size() ||
                                   rdval_log.size() < want_rdval.size());
          i++
      ) begin
        @(posedge clk);
      end

      // Wait out the skew limit, since a trailing op may have no output of its own
      wait_cycles(320);

      // Compare with the program
      if (tx_log.size() != want_tx.size() || local_log.size() != want_local.size() ||
          rdval_log.size() != want_rdval.size()) begin
        fail($sformatf(
             "saw %0d packets, %0d register accesses, %0d read values; expected %0d, %0d, %0d",
             tx_log.size(),
             local_log.size(),
             rdval_log.size(),
             want_tx.size(),
             want_local.size(),
             want_rdval.size()
             ));
      end
      for (int i = 0; i < want_tx.size() && i < tx_log.size(); i++) begin
        tx_req_t seen;
        logic [63:0] mask;
        seen = tx_log[i].req;
        mask = (want_tx[i].len == 8) ? '1 : ((64'd1 << (8 * want_tx[i].len)) - 1);
        if (seen.ptype != want_tx[i].ptype || seen.dst != want_tx[i].dst ||
            seen.addr != want_tx[i].addr || seen.len != want_tx[i].len ||
            (seen.ptype != PKT_READ_REQ && (seen.data & mask) != (want_tx[i].data & mask))) begin
          fail($sformatf("packet %0d differs from the program", i));
        end
      end
      for (int i = 0; i < want_local.size() && i < local_log.size(); i++) begin
        if (local_log[i].write != want_local[i].write || local_log[i].addr != want_local[i].addr ||
            (want_local[i].write && want_local[i].addr[11:8] != 4'h1 &&
             local_log[i].wdata != want_local[i].wdata) ||
            (want_local[i].write && local_log[i].slice_wdata != want_local[i].slice_wdata)) begin
          fail($sformatf(
               "register access %0d differs: addr %h slices %h, expected %h %h",
               i,
               local_log[i].addr,
               local_log[i].slice_wdata,
               want_local[i].addr,
               want_local[i].slice_wdata
               ));
        end
      end
      for (int i = 0; i < want_rdval.size() && i < rdval_log.size(); i++) begin
        if (rdval_log[i].op != want_rdval[i]) begin
          fail($sformatf(
               "read value %0d: %h, expected %h",
               i,
               rdval_log[i].op.data[63:0],
               want_rdval[i].data[63:0]
               ));
        end
      end
      if (live[faulty]) begin
        expect_voteouts(3'b001 << faulty, absent ? VO_SKEW : VO_MISCOMPARE);
      end else begin
        expect_voteouts('0, VO_MISCOMPARE);
      end
      expect_halt(1'b0);
      expect_events(EVT_RX_DROP, 0);
      expect_events(EVT_PIO_READ_FAIL, 0);
      auto_respond = 1'b0;
    end

    // Reset in the middle of traffic, then a clean run
    start_case("reset_mid_traffic", 3'b111, 3'b000, 1'b1, 64);
    for (int i = 0; i < 40; i++) begin
      present_all(3'b111, remote_write(8'h05, 32'h1000 + 32'(8 * i), 64'(i), 8'hFF), 1);
    end
    wait_cycles(12);
    start_case("after_reset", 3'b111, 3'b000, 1'b1, 64);
    for (int i = 0; i < 8; i++) begin
      present_all(3'b111, remote_write(8'h06, 32'h2000 + 32'(8 * i), 64'(i + 100), 8'hFF), 0);
    end
    wait_cycles(30);
    expect_tx_count(8);
    for (int i = 0; i < 8 && i < tx_log.size(); i++) begin
      expect_tx(i, PKT_WRITE, 8'h06, 32'h2000 + 32'(8 * i), 8, 64'(i + 100));
    end
    expect_voteouts('0, VO_MISCOMPARE);

    // A slice voted out by another unit while an op waits for it
    start_case("voted_out_mid_op", 3'b111, 3'b000, 1'b1, 1000);
    present(0, op_a, 1);
    present(1, op_a, 1);
    op_a = remote_write(8'h05, 32'h1000, DataA, 8'hFF);
    present(0, op_a, 1);
    present(1, op_a, 1);
    wait_cycles(20);
    if (rdval_log.size() != 0 || tx_log.size() != 0) begin
      fail("op ran before the lagging slice");
    end
    @(negedge clk);
    software_we   = 1'b1;
    software_live = 3'b011;
    @(negedge clk);
    software_we = 1'b0;
    wait_cycles(20);
    drive_response(8'h07, read_seq, read_tag, 10'd4, 64'h0102_0304, 1'b0);
    wait_cycles(20);
    expect_tx_count(2);
    expect_tx(1, PKT_WRITE, 8'h05, 32'h1000, 8, DataA);
    expect_voteouts('0, VO_MISCOMPARE);

    // The leader voted out by another unit while it runs ahead alone
    start_case("leader_voted_out", 3'b111, 3'b000, 1'b1, 1000);
    op_b = remote_write(8'h0A, 32'h2000, DataB, 8'hFF);
    present(0, op_b, 1);
    present(0, op_b, 1);
    wait_cycles(10);
    @(negedge clk);
    software_we   = 1'b1;
    software_live = 3'b110;
    @(negedge clk);
    software_we = 1'b0;
    op_c = remote_write(8'h0C, 32'h3000, DataC, 8'hFF);
    present(1, op_c, 1);
    present(2, op_c, 3);
    wait_cycles(20);
    expect_tx_count(1);
    expect_tx(0, PKT_WRITE, 8'h0C, 32'h3000, 8, DataC);

    // Disabled hub takes no op of a live slice
    start_case("disabled", 3'b111, 3'b000, 1'b1, 40);
    cfg.enable = 1'b0;
    present_all(3'b111, op_b, 1);
    wait_cycles(20);
    if (slice_queue[0].size() != 1) begin
      fail("op taken while disabled");
    end
    // Enable away from the clock edge, so that the port recording sees what the voter took
    @(negedge clk);
    cfg.enable = 1'b1;
    wait_cycles(20);
    expect_tx_count(1);

    // Halt input stops execution
    start_case("halted", 3'b111, 3'b000, 1'b1, 40);
    halt_follow   = 1'b0;
    halt_in_force = 1'b1;
    present_all(3'b111, op_b, 1);
    wait_cycles(20);
    expect_tx_count(0);
    halt_in_force = 1'b0;

    // A forced fault in the second decision copy
    start_case("fault_decision_copy", 3'b111, 3'b000, 1'b1, 40);
    fault_expected = 1'b1;
    force u_dut.decision_b = '0;
    present_all(3'b111, op_b, 1);
    wait_cycles(3);
    begin
      longint executed_at;
      longint flagged_at;
      longint request_at;
      longint freeze_at;
      executed_at = -1;
      flagged_at  = -1;
      request_at  = -1;
      freeze_at   = -1;
      for (int i = 0; i < 20; i++) begin
        @(posedge clk);
        if (u_dut.decision_a.execute && executed_at < 0) begin
          executed_at = cycle;
        end
        if (rail_flagged[1] && flagged_at < 0) begin
          flagged_at = cycle;
        end
        if (tx.valid && request_at < 0) begin
          request_at = cycle;
        end
        if (freeze && freeze_at < 0) begin
          freeze_at = cycle;
        end
      end
      if (flagged_at < 0 || freeze_at < 0 || executed_at < 0) begin
        fail("decision rail did not flag the forced copy");
      end else begin
        $display("  decision at %0d, rail flagged at +%0d, request valid at +%0d, freeze at +%0d",
                 executed_at, flagged_at - executed_at, request_at - executed_at,
                 freeze_at - executed_at);
        if (flagged_at - executed_at > 2) begin
          fail("decision rail flagged late");
        end
        // The first flit can leave no earlier than 1 + 5 cycles after the request
        if (request_at >= 0 && freeze_at >= request_at + 6) begin
          fail("freeze does not precede the first flit");
        end
      end
    end
    release u_dut.decision_b;

    start_case("fault_compare_copy", 3'b111, 3'b000, 1'b1, 40);
    fault_expected = 1'b1;
    force u_dut.agree_entry_b = 3'b000;
    present(0, op_b, 1);
    present(1, op_b, 4);
    present(2, op_b, 4);
    wait_cycles(15);
    if (!rail_flagged[0]) begin
      fail("compare rail did not flag the forced copy");
    end
    release u_dut.agree_entry_b;

    start_case("fault_classify_copy", 3'b111, 3'b000, 1'b1, 40);
    fault_expected = 1'b1;
    force u_dut.agree_check = 3'b000;
    present(0, op_b, 1);
    present(1, op_b, 4);
    present(2, op_b, 4);
    wait_cycles(15);
    if (!rail_flagged[0]) begin
      fail("compare rail did not flag the forced classification");
    end
    release u_dut.agree_check;

    // Parity error on a slice op
    start_case("op_parity", 3'b111, 3'b000, 1'b1, 40);
    fatal_expected = 1'b1;
    slice_queue[1].push_back('{op: op_b, at: cycle + 1, bad_parity: 1'b1});
    wait_cycles(10);
    if (!fatal_seen) begin
      fail("parity error was not reported");
    end

    // Parity of a held copy, of the dissent copy and of a decided op
    start_case("entry_parity", 3'b111, 3'b000, 1'b1, 40);
    fault_expected = 1'b1;
    present(0, op_b, 1);
    wait_cycles(5);
    flipped_parity = ~u_dut.entry_parity_q;
    force u_dut.entry_parity_q = flipped_parity;
    present(1, op_b, 1);
    wait_cycles(5);
    release u_dut.entry_parity_q;
    if (!rail_flagged[0]) begin
      fail("held copy parity error was not reported");
    end

    start_case("dissent_parity", 3'b111, 3'b000, 1'b1, 40);
    fault_expected = 1'b1;
    // The dissent copy is decided, so the check at execution sees it too
    fatal_expected = 1'b1;
    op_c = op_b;
    op_c.data = ~op_b.data;
    present(0, op_b, 1);
    present(1, op_c, 3);
    wait_cycles(8);
    flipped_bit = !u_dut.dissent_parity_q;
    force u_dut.dissent_parity_q = flipped_bit;
    present(2, op_c, 1);
    wait_cycles(5);
    release u_dut.dissent_parity_q;
    if (!rail_flagged[0]) begin
      fail("dissent copy parity error was not reported");
    end

    start_case("deadline_parity", 3'b111, 3'b000, 1'b1, 40);
    fault_expected = 1'b1;
    present(0, op_b, 1);
    wait_cycles(5);
    flipped_parity = ~u_dut.entry_deadline_parity_q;
    force u_dut.entry_deadline_parity_q = flipped_parity;
    wait_cycles(3);
    release u_dut.entry_deadline_parity_q;
    if (!rail_flagged[0]) begin
      fail("deadline parity error was not reported");
    end

    // Upset of a control flop in the first copy: parity and the state rail
    start_case("control_parity", 3'b111, 3'b000, 1'b1, 40);
    fatal_expected = 1'b1;
    fault_expected = 1'b1;
    wait_cycles(4);
    begin
      @(negedge clk);
      fault_state = u_dut.u_core_a.state_q;
      fault_state.bad[1] = !fault_state.bad[1];
      force u_dut.u_core_a.state_q = fault_state;
      @(negedge clk);
      release u_dut.u_core_a.state_q;
    end
    wait_cycles(4);
    if (!fatal_seen) begin
      fail("control state upset was not reported");
    end
    if (!rail_flagged[2]) begin
      fail("state rail did not flag the upset");
    end

    // One fault in each undoubled path of the first control copy
    voter_fault("leader_choice");
    voter_fault("read_select");
    voter_fault("op_number");
    voter_fault("state_update");
    voter_fault("request");
    voter_fault("deadline");
    voter_fault("stage_pop");

    // One fault on each path that a parity bit or a second copy now covers
    late_fault("head_parity");
    late_fault("rendezvous_data");
    late_fault("read_value");
    late_fault("voteout");
    late_fault("send_state");

    // A fatal with the voter's fatal register stuck low still halts the hub
    start_case("fatal_register_stuck", 3'b111, 3'b000, 1'b1, 40);
    fatal_expected = 1'b1;
    fault_expected = 1'b1;
    force u_dut.fatal_q = 1'b0;
    slice_queue[1].push_back('{op: op_b, at: cycle + 1, bad_parity: 1'b1});
    wait_cycles(10);
    release u_dut.fatal_q;
    if (!freeze) begin
      fail("parity error did not freeze with the fatal register stuck low");
    end

    rst_n = 1'b0;
    wait_cycles(2);
    if (errors == 0) begin
      $display("TEST PASSED tb_pio_voter");
    end else begin
      $display("TEST FAILED tb_pio_voter (%0d errors)", errors);
    end
    $finish;
  end

  // Fail on an unknown valid, ready, flag or halt, which the monitors would take as low
  logic [24:0] control_bits;

  assign control_bits = {
      slice_if[0].valid,
      slice_if[0].ready,
      slice_if[1].valid,
      slice_if[1].ready,
      slice_if[2].valid,
      slice_if[2].ready,
      tx.valid,
      tx.ready,
      tx.done_valid,
      local_if.req_valid,
      local_if.req_ready,
      local_if.rsp_valid,
      rdval.valid,
      rdval.ready,
      fabric_rsp.valid,
      fail0.valid,
      fail1.valid,
      fail2.valid,
      voteout.halt,
      evt.evt.valid,
      check.fatal,
      selfcheck_evt.evt.valid,
      freeze,
      selfcheck_halt,
      halt_in
  };

  always @(posedge clk) begin
    if (rst_n && $isunknown(control_bits)) begin
      fail($sformatf("unknown valid, ready, flag or halt: %b", control_bits));
    end
  end
endmodule
