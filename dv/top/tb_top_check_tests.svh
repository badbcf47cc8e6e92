// Self-check fault tests

// Values forced by the fault tests
logic [NumSlices-1:0] voter_fault_lead;
logic [qtm_pio_voter_pkg::IndexWidth-1:0] voter_fault_index;
qtm_pio_voter_pkg::vote_state_t voter_fault_state;
tx_req_t voter_fault_request;
longint voter_injected_at;
qtm_tx_pkg::node_state_t node_fault_state;

// Copies of the voter's control core that differ, or a FIFO read whose entry
// is not the head op that the second copy expects
function automatic bit voter_copies_disagree();
  bit wrong_read;
  wrong_read = dut.u_pio_voter.decision_b.execute && !dut.u_pio_voter.decision_b.use_dissent &&
      (dut.u_pio_voter.exec_in.op !==
       dut.u_pio_voter.entry_op_q[dut.u_pio_voter.state_b.head[qtm_pio_voter_pkg::IndexWidth-1:0]]);
  return (dut.u_pio_voter.state_a !== dut.u_pio_voter.state_b) ||
      (dut.u_pio_voter.lead !== dut.u_pio_voter.lead_b) || (dut.u_pio_voter.record !== dut.u_pio_voter.record_b) ||
      (dut.u_pio_voter.decision_a !== dut.u_pio_voter.decision_b) || wrong_read ||
      (dut.u_pio_voter.u_exec.state_q == dut.u_pio_voter.u_exec.XSend &&
       dut.u_pio_voter.u_exec.req_q !== dut.u_pio_voter.u_exec.req_check_q);
endfunction

function automatic bit voter_remote_write(pio_op_t op);
  return op.write && op.addr[PioRegionLsb+:2] == PIO_REGION_MEMORY;
endfunction

// Force one fault into the first control copy of the voter in mid-traffic
task automatic voter_inject(string path);
  voter_injected_at = -1;
  while (voter_injected_at < 0) begin
    @(negedge clk_i);
    case (path)
      "leader_choice": begin
        if (dut.u_pio_voter.lead_b != '0 && dut.u_pio_voter.tail_q >= 5) begin
          voter_fault_lead = {dut.u_pio_voter.lead_b[NumSlices-2:0], dut.u_pio_voter.lead_b[NumSlices-1]};
          force dut.u_pio_voter.u_core_a.lead = voter_fault_lead;
          voter_injected_at = cycle;
        end
      end
      "read_select": begin
        // Pick a head whose neighbour in the FIFO is another remote write, so
        // that the wrong entry would put wrong bytes on the fabric
        pio_op_t head_op = dut.u_pio_voter.entry_op_q[dut.u_pio_voter.head_index];
        pio_op_t wrong_op;
        voter_fault_index = dut.u_pio_voter.head_index - 1'b1;
        wrong_op = dut.u_pio_voter.entry_op_q[voter_fault_index];
        if (dut.u_pio_voter.decision_b.execute && !dut.u_pio_voter.decision_b.use_dissent &&
            dut.u_pio_voter.head_q >= 5 && voter_remote_write(wrong_op) && voter_remote_write(head_op) &&
            wrong_op.data != head_op.data) begin
          force dut.u_pio_voter.head_index = voter_fault_index;
          voter_injected_at = cycle;
        end
      end
      "op_number": begin
        if (dut.u_pio_voter.decision_b.execute && dut.u_pio_voter.head_q >= 5) begin
          voter_fault_state = dut.u_pio_voter.u_core_a.state_d;
          voter_fault_state.head = voter_fault_state.head + 1'b1;
          voter_fault_state.head_next = voter_fault_state.head_next + 1'b1;
          force dut.u_pio_voter.u_core_a.state_d = voter_fault_state;
          voter_injected_at = cycle;
        end
      end
      "request": begin
        if (dut.u_pio_voter.u_exec.load && voter_remote_write(dut.u_pio_voter.u_exec.op) &&
            !dut.u_pio_voter.u_exec.invalid && dut.u_pio_voter.head_q >= 5) begin
          voter_fault_request = dut.u_pio_voter.u_exec.req_d;
          voter_fault_request.data[0] = !voter_fault_request.data[0];
          force dut.u_pio_voter.u_exec.req_d = voter_fault_request;
          voter_injected_at = cycle;
        end
      end
      default: begin
        if (dut.u_pio_voter.decision_b.execute && dut.u_pio_voter.head_q >= 5) begin
          voter_fault_state = dut.u_pio_voter.u_core_a.state_d;
          voter_fault_state.bad = ~voter_fault_state.bad;
          force dut.u_pio_voter.u_core_a.state_d = voter_fault_state;
          voter_injected_at = cycle;
        end
      end
    endcase
  end
  @(negedge clk_i);
  release dut.u_pio_voter.u_core_a.lead;
  release dut.u_pio_voter.head_index;
  release dut.u_pio_voter.u_core_a.state_d;
  release dut.u_pio_voter.u_exec.req_d;
endtask

// One fault in a path of the voter that has a single copy in front of the
// storage: freeze and halt within two cycles, no flit after, no wrong packet
task automatic test_voter_fault(string path); /*verilator no_inline_task*/
  longint disagree_at = -1;
  longint freeze_at = -1;
  longint halt_at = -1;
  longint flits_after = 0;
  cfg.weight_read = 0;
  cfg.num_ops = 60;
  start_program(cfg.num_ops);
  voter_injected_at = -1;
  bring_up();

  // The voter's own assertions and those of the checks on its outputs see
  // the faulty copy and stay off to the end
  force dut.u_pio_voter.u_checker.check_enable = 1'b0;
  force dut.u_pio_join.u_decided_check.u_code_check_checker.check_enable = 1'b0;
  force dut.u_membership.u_voter_check.u_copy_check_checker.check_enable = 1'b0;
  force dut.u_tx_node.u_pio_check.u_code_check_checker.check_enable = 1'b0;
  force dut.u_csr.local_i.u_access_check.u_code_check_checker.check_enable = 1'b0;
  force dut.u_csr.local_i.g_slice_check[0].u_slice_check.u_code_check_checker.check_enable = 1'b0;
  force dut.u_csr.local_i.g_slice_check[1].u_slice_check.u_code_check_checker.check_enable = 1'b0;
  force dut.u_csr.local_i.g_slice_check[2].u_slice_check.u_code_check_checker.check_enable = 1'b0;
  force dut.u_csr.u_voter_evt_check.u_copy_check_checker.check_enable = 1'b0;
  force dut.u_rdv_irq.u_voter_check.u_code_check_checker.check_enable = 1'b0;
  force dut.u_slice_port0.u_pio.u_ready_check.u_copy_check_checker.check_enable = 1'b0;
  force dut.u_slice_port1.u_pio.u_ready_check.u_copy_check_checker.check_enable = 1'b0;
  force dut.u_slice_port2.u_pio.u_ready_check.u_copy_check_checker.check_enable = 1'b0;
  fork
    env.run_slices();
    voter_inject(path);
    begin
      // Watch until 200 cycles after the halt, or 2000 after the fault without one
      while (halt_at >= 0 ? cycle < halt_at + 200 : (voter_injected_at < 0 || cycle < voter_injected_at + 2000)) begin
        @(posedge clk_i);
        if (voter_injected_at >= 0 && disagree_at < 0 && voter_copies_disagree()) disagree_at = cycle;
        if (dut.freeze && freeze_at < 0) freeze_at = cycle;
        if (halt_o && halt_at < 0) halt_at = cycle;
        if (halt_at >= 0 && cycle >= halt_at + 2 && (tx[0].tvalid || tx[1].tvalid))
          flits_after++;
      end
    end
  join
  $display("[%0d] %s: injected at %0d, disagreement at %0d, freeze at +%0d, halt_o at +%0d", cycle, test_name,
           voter_injected_at, disagree_at, freeze_at - disagree_at, halt_at - disagree_at);
  if (disagree_at < 0) fail("the fault made the copies disagree nowhere");
  else if (freeze_at < 0 || freeze_at - disagree_at > 2) fail("no freeze within two cycles of the disagreement");
  else if (halt_at < 0 || halt_at - disagree_at > 2) fail("halt_o not raised within two cycles of the disagreement");
  if (flits_after != 0) fail($sformatf("%0d flits left more than two cycles after the halt", flits_after));

  // Every packet that started on the fabric has been matched against the
  // voted ops as it arrived. The model does not predict which PIO ops were
  // answered before a self-check halt, so only those presented after it are
  // checked, and each must get SLVERR.
  env.ref_model.halt = 1;
  env.wait_quiet();
  foreach (env.slices[s]) begin
    foreach (env.slices[s].results[i]) begin
      qtm_slice_result result = env.slices[s].results[i];
      int resp = result.op.is_write() ? result.bresp : result.rresp;
      if (halt_at >= 0 && result.aw_cycle > halt_at + 2 && result.w_cycle > halt_at + 2 && resp != RSP_SLVERR)
        fail($sformatf("slice %0d %s presented after the halt and answered %0d", s, result.op.describe(), resp));
    end
    env.slices[s].results.delete();
  end
  finish_test(0);
endtask

// One parity error forced into a destination table entry as a request reads it in mid-traffic:
// the hub halts, and the table's own EVT_PARITY_FATAL is the only report
task automatic test_node_state_parity(); /*verilator no_inline_task*/
  bit [NodeWidth-1:0] node;
  bit [23:0] want;
  bit [ApbDataWidth-1:0] cause;
  bit [ApbDataWidth-1:0] halt_info;
  bit [ApbDataWidth-1:0] first;
  bit [ApbDataWidth-1:0] first_info;
  int unsigned reports;
  int unsigned reads = 0;
  longint injected_at = -1;
  longint halt_at = -1;
  cfg.weight_read = 0;
  cfg.num_ops = 60;
  start_program(cfg.num_ops);
  bring_up();
  fork
    env.run_slices();
    begin
      // Flip the parity bit of the fourth request decided from a stored entry
      while (injected_at < 0 && cycle < reset_release + 20000) begin
        @(negedge clk_i);
        if (dut.u_tx_node.b_valid_q && dut.u_tx_node.b_op_q.is_req && !dut.u_tx_node.bypass_hit_q &&
            !dut.u_tx_node.old_hit_q && dut.u_tx_node.init_q[dut.u_tx_node.b_op_q.node] && ++reads == 4) begin
          node_fault_state = dut.u_tx_node.raw_state;
          node_fault_state.parity = !node_fault_state.parity;
          node = dut.u_tx_node.b_op_q.node;
          force dut.u_tx_node.raw_state = node_fault_state;
          injected_at = cycle;
        end
      end
      @(negedge clk_i);
      release dut.u_tx_node.raw_state;
    end
    begin
      // Watch until 200 cycles after the halt, or 2000 after the fault without one
      while (halt_at >= 0 ? cycle < halt_at + 200 :
             (injected_at < 0 ? cycle < reset_release + 20000 : cycle < injected_at + 2000)) begin
        @(posedge clk_i);
        if (halt_o && halt_at < 0) halt_at = cycle;
      end
    end
  join
  $display("[%0d] %s: parity of node %0d flipped at %0d, halt_o at +%0d", cycle, test_name, node, injected_at,
           halt_at - injected_at);
  if (injected_at < 0) fail("no request was decided from a stored entry");
  else if (halt_at < 0) fail("no halt after the parity error");

  // Let the slices finish, answered SLVERR after the halt
  env.ref_model.halt = 1;
  env.wait_quiet();
  foreach (env.slices[s]) env.slices[s].results.delete();

  // Read the fatal capture, the first-error capture and the counters
  want = 24'(1 << 16) | 24'(node);
  env.apb.read(qtm_reg_pkg::RegHaltCause, cause);
  env.apb.read(qtm_reg_pkg::RegHaltInfo, halt_info);
  env.apb.read(qtm_reg_pkg::RegFirstErr, first);
  env.apb.read(qtm_reg_pkg::RegFirstErrInfo, first_info);
  read_event(EVT_PARITY_FATAL, reports);
  $display("[%0d] %s: HALT_CAUSE %08h HALT_INFO %06h FIRST_ERR %08h FIRST_ERR_INFO %06h EVT_PARITY_FATAL %0d",
           cycle, test_name, cause, halt_info, first, first_info, reports);
  if (!cause[qtm_reg_pkg::HaltCauseHaltedLsb] || !cause[qtm_reg_pkg::HaltCauseFatalLsb] ||
      cause[qtm_reg_pkg::HaltCauseCfgParityLsb] || cause[qtm_reg_pkg::HaltCauseCodeLsb+:5] != EVT_PARITY_FATAL ||
      cause[qtm_reg_pkg::HaltCauseSourceLsb+:8] != 13)
    fail($sformatf("HALT_CAUSE %08h, expected halted and fatal, code %0d from source 13", cause, EVT_PARITY_FATAL));
  if (halt_info != 32'(want)) fail($sformatf("HALT_INFO %06h, expected %06h", halt_info, want));
  if (!first[qtm_reg_pkg::FirstErrValidLsb] || first[qtm_reg_pkg::FirstErrMoreLsb] ||
      first[qtm_reg_pkg::FirstErrCodeLsb+:5] != EVT_PARITY_FATAL || first[qtm_reg_pkg::FirstErrSourceLsb+:8] != 13)
    fail($sformatf("FIRST_ERR %08h, expected valid without MORE, code %0d from source 13", first,
                   EVT_PARITY_FATAL));
  if (first_info != 32'(want)) fail($sformatf("FIRST_ERR_INFO %06h, expected %06h", first_info, want));
  if (reports != 1) fail($sformatf("EVT_PARITY_FATAL counted %0d, expected 1", reports));
  expect_event(EVT_DEST_DOWN, 0, 0);
  finish_test(0);
endtask

// Run the named test if it belongs here
task automatic run_check_test(string name, output bit found); /*verilator no_inline_task*/
  found = 1'b1;
  case (name)
    "top_voter_fault_leader_choice": test_voter_fault("leader_choice");
    "top_voter_fault_read_select": test_voter_fault("read_select");
    "top_voter_fault_op_number": test_voter_fault("op_number");
    "top_voter_fault_state_update": test_voter_fault("state_update");
    "top_voter_fault_request": test_voter_fault("request");
    "top_node_state_parity": test_node_state_parity();
    default: found = 1'b0;
  endcase
endtask
