// Membership controller testbench

module tb_membership;
  import qtm_pkg::*;

  localparam int NumSources = 8;
  localparam longint Watchdog = 10_000;

  logic clk;
  logic rst_n;
  cfg_t cfg;
  longint cycle;
  int errors;

  qtm_member_ctl_if ctl ();
  qtm_voteout_if source[NumSources] ();
  qtm_member_if member ();
  qtm_evt_if evt ();
  qtm_check_if #(.Rails(1)) check ();

  logic [NumSources-1:0][NumSlices-1:0] req;
  vo_reason_e [NumSources-1:0][NumSlices-1:0] reason;
  logic [NumSources-1:0] halt;
  logic [NumSlices-1:0] join_set;
  logic [NumSlices-1:0] join_live;
  evt_t evt_log[$];
  logic fault_expected;

  // Second copy of the voter's request, and the phase
  qtm_voteout_if voter_b ();
  logic phase;
  logic [1:0] voter_rail;

  assign voter_b.req    = req[0];
  assign voter_b.reason = reason[0];
  assign voter_b.halt   = halt[0];

  for (genvar i = 0; i < NumSources; i++) begin : g_source
    assign source[i].req    = req[i];
    assign source[i].reason = reason[i];
    assign source[i].halt   = halt[i];
  end

  // Sources: 0 voter, 1 slice 0, 2 slice 1, 3 slice 2, 4 replicator, 5 APB, 6 read comparator,
  // 7 join failure
  qtm_membership u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cfg_i      (cfg),
      .ctl        (ctl),
      .from_voter (source[0]),
      .from_voter_b(voter_b),
      .phase_i    (phase),
      .phase_n_i  (!phase),
      .voter_rail_o(voter_rail),
      .from_cmp   (source[6]),
      .from_slice0(source[1]),
      .from_slice1(source[2]),
      .from_slice2(source[3]),
      .from_repl  (source[4]),
      .from_csr   (source[5]),
      .from_join  (source[7]),
      .join_set_i (join_set),
      .join_live_i(join_live),
      .member     (member),
      .evt        (evt),
      .check      (check)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Toggle the phase, and check the voter's pair in every cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      phase <= 1'b0;
    end else begin
      phase <= !phase;
      if (voter_rail == 2'b00 || voter_rail == 2'b11) begin
        fail("voter request pair flagged without a fault");
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $error("cycle watchdog expired");
      $display("TEST FAILED tb_membership");
      $finish;
    end
    if (rst_n && evt.evt.valid) begin
      evt_log.push_back(evt.evt);
    end
    if (rst_n && !fault_expected && (check.rails[0] == 2'b00 || check.rails[0] == 2'b11)) begin
      fail("rail flagged without a fault");
    end
    if (rst_n && check.fatal) begin
      fail("fatal flagged");
    end
    if (!rst_n && (member.live != '0 || ctl.halt_req || evt.evt.valid)) begin
      fail("outputs active in reset");
    end
  end

  task automatic fail(input string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endtask

  task automatic step();
    @(negedge clk);
  endtask

  // Check the complements that the voter's second core reads
  always @(posedge clk) begin
    if (!fault_expected &&
        (member.live_n !== ~member.live || member.probation_n !== ~member.probation)) begin
      fail("a mask complement differs from its mask");
    end
  end

  task automatic start(input string name, input logic [NumSlices-1:0] live,
                       input logic allow_simplex);
    $display("[%0d] case %s", cycle, name);
    rst_n = 1'b0;
    req = '0;
    halt = '0;
    reason = '{default: VO_SOFTWARE};
    cfg = '0;
    cfg.allow_simplex = allow_simplex;
    ctl.live_we = 1'b0;
    ctl.probation_we = 1'b0;
    join_set = '0;
    join_live = '0;
    fault_expected = 1'b0;
    step();
    step();
    rst_n = 1'b1;
    ctl.live_we = 1'b1;
    ctl.live_wdata = live;
    step();
    ctl.live_we = 1'b0;
    cfg.enable  = 1'b1;
    evt_log.delete();
    if (member.live != live) begin
      fail($sformatf("live %b after the write, expected %b", member.live, live));
    end
  endtask

  task automatic request(input int index, input logic [NumSlices-1:0] mask, input vo_reason_e why);
    req[index] = mask;
    reason[index] = '{default: why};
  endtask

  task automatic apply();
    step();
    req  = '0;
    halt = '0;
  endtask

  task automatic expect_join(input logic [NumSlices-1:0] joining, input string what);
    if (member.joining != joining) begin
      fail($sformatf("%s: joining %b, expected %b", what, member.joining, joining));
    end
  endtask

  task automatic set_join(input logic [NumSlices-1:0] mask, input logic [NumSlices-1:0] live);
    join_set  = mask;
    join_live = live;
    step();
    join_set  = '0;
    join_live = '0;
  endtask

  task automatic expect_state(input logic [NumSlices-1:0] live, input logic halted);
    if (member.live != live || ctl.halt_req != halted) begin
      fail($sformatf(
           "live %b halt %0d, expected live %b halt %0d", member.live, ctl.halt_req, live, halted));
    end
  endtask

  // A requested vote-out below the policy applied by both update copies without a halt. The
  // request keeps the live-fall check quiet, so only the policy check may fire.
  task automatic inject_policy();
    start("fault_policy", 3'b011, 1'b0);
    request(0, 3'b010, VO_MISCOMPARE);
    force u_dut.live_a = 3'b001;
    force u_dut.live_b = 3'b001;
    force u_dut.halt_a = 1'b0;
    force u_dut.halt_b = 1'b0;
    apply();
    release u_dut.live_a;
    release u_dut.live_b;
    release u_dut.halt_a;
    release u_dut.halt_b;
    expect_state(3'b001, 1'b0);

    // Restore by a software write, so the mask does not stay below the policy
    cfg.enable = 1'b0;
    ctl.live_we = 1'b1;
    ctl.live_wdata = 3'b011;
    step();
    ctl.live_we = 1'b0;
    cfg.enable = 1'b1;
    step();
    step();
    expect_state(3'b011, 1'b0);
  endtask

  initial begin
    string fault;

    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    ctl.live_wdata = '0;
    ctl.probation_wdata = '0;

    // Fault injection runs alone
    if ($value$plusargs("fault=%s", fault)) begin
      if (fault == "policy") inject_policy();
      else fail($sformatf("unknown fault %s", fault));
      rst_n = 1'b0;
      step();
      if (errors == 0) $display("TEST PASSED tb_membership");
      else $display("TEST FAILED tb_membership (%0d errors)", errors);
      $finish;
    end

    // Software writes the live mask only while disabled
    start("live_write", 3'b111, 1'b0);
    ctl.live_we = 1'b1;
    ctl.live_wdata = 3'b011;
    step();
    ctl.live_we = 1'b0;
    expect_state(3'b111, 1'b0);
    if (member.joining != '0) begin
      fail("joining mask not zero");
    end

    // Probation bits follow software
    ctl.probation_we = 1'b1;
    ctl.probation_wdata = 3'b101;
    step();
    ctl.probation_we = 1'b0;
    if (member.probation != 3'b101) begin
      fail("probation write lost");
    end

    // One vote-out, seen in the next cycle
    start("single_voteout", 3'b111, 1'b0);
    request(4, 3'b010, VO_MEM_TIMEOUT);
    expect_state(3'b111, 1'b0);
    step();
    req = '0;
    expect_state(3'b101, 1'b0);
    step();
    step();
    if (evt_log.size() != 1 || evt_log[0].code != EVT_VOTE_OUT || evt_log[0].info[2:0] != 3'b010 ||
        evt_log[0].info[6:4] != VO_MEM_TIMEOUT) begin
      fail("vote-out event wrong");
    end

    // Two in one cycle, slice 0 first, reason of the first requester
    start("two_in_one_cycle", 3'b111, 1'b1);
    request(5, 3'b001, VO_SOFTWARE);
    request(0, 3'b101, VO_MISCOMPARE);
    request(3, 3'b100, VO_MEM_ERROR);
    apply();
    expect_state(3'b010, 1'b0);
    step();
    step();
    step();
    if (evt_log.size() != 2 || evt_log[0].info[2:0] != 3'b001 || evt_log[1].info[2:0] != 3'b100 ||
        evt_log[0].info[6:4] != VO_MISCOMPARE || evt_log[1].info[6:4] != VO_MISCOMPARE) begin
      fail("events of two vote-outs wrong");
    end

    // One voter request gives each slice its own reason
    start("voter_slice_reasons", 3'b111, 1'b1);
    req[0] = 3'b110;
    reason[0][1] = VO_MISCOMPARE;
    reason[0][2] = VO_SKEW;
    apply();
    expect_state(3'b001, 1'b0);
    step();
    step();
    step();
    if (evt_log.size() != 2 || evt_log[0].info[2:0] != 3'b010 || evt_log[1].info[2:0] != 3'b100 ||
        evt_log[0].info[6:4] != VO_MISCOMPARE || evt_log[1].info[6:4] != VO_SKEW) begin
      fail("reasons of one voter request for two slices wrong");
    end

    // The read comparator's reason comes after the voter's and before the replicator's
    start("comparator_reason", 3'b111, 1'b1);
    request(4, 3'b011, VO_MEM_TIMEOUT);
    request(6, 3'b010, VO_MISCOMPARE);
    apply();
    expect_state(3'b100, 1'b0);
    step();
    step();
    step();
    if (evt_log.size() != 2 || evt_log[0].info[6:4] != VO_MEM_TIMEOUT ||
        evt_log[1].info[6:4] != VO_MISCOMPARE) begin
      fail("reasons of a comparator and a replicator vote-out wrong");
    end

    start("comparator_first", 3'b111, 1'b1);
    request(0, 3'b001, VO_SKEW);
    request(6, 3'b001, VO_MISCOMPARE);
    apply();
    expect_state(3'b110, 1'b0);
    step();
    step();
    if (evt_log.size() != 1 || evt_log[0].info[6:4] != VO_SKEW) begin
      fail("voter reason not ahead of the comparator's");
    end

    // Order within a cycle against the policy
    start("order_policy", 3'b111, 1'b0);
    request(2, 3'b010, VO_MEM_TIMEOUT);
    request(1, 3'b001, VO_MEM_TIMEOUT);
    apply();
    expect_state(3'b110, 1'b1);

    start("order_policy_high", 3'b111, 1'b0);
    request(4, 3'b110, VO_MEM_TIMEOUT);
    apply();
    expect_state(3'b101, 1'b1);

    // DMR falls to simplex only by policy
    start("dmr_no_simplex", 3'b011, 1'b0);
    request(0, 3'b001, VO_MISCOMPARE);
    apply();
    expect_state(3'b011, 1'b1);
    start("dmr_simplex", 3'b011, 1'b1);
    request(0, 3'b001, VO_MISCOMPARE);
    apply();
    expect_state(3'b010, 1'b0);
    request(0, 3'b010, VO_MISCOMPARE);
    apply();
    expect_state(3'b010, 1'b1);

    // A request for a slice that is out is ignored
    start("not_live_ignored", 3'b011, 1'b0);
    request(0, 3'b100, VO_MISCOMPARE);
    apply();
    expect_state(3'b011, 1'b0);

    // A halt request halts and stays
    start("halt_request", 3'b111, 1'b0);
    halt[0] = 1'b1;
    apply();
    expect_state(3'b111, 1'b1);
    step();
    step();
    expect_state(3'b111, 1'b1);

    // A join sets the joining bit, and the commit makes the slice live
    start("join_commit", 3'b011, 1'b0);
    set_join(3'b100, '0);
    expect_join(3'b100, "after the request");
    expect_state(3'b011, 1'b0);
    set_join('0, 3'b100);
    expect_join(3'b000, "after the commit");
    expect_state(3'b111, 1'b0);
    step();
    if (evt_log.size() != 0) begin
      fail("a commit reported an event");
    end

    // Requests for a live slice, for two slices, or beside a join, are ignored
    start("join_refused", 3'b011, 1'b0);
    set_join(3'b001, '0);
    expect_join(3'b000, "live slice");
    set_join(3'b100, '0);
    expect_join(3'b100, "first request");
    start("join_two", 3'b001, 1'b1);
    set_join(3'b110, '0);
    expect_join(3'b000, "two slices at once");
    set_join(3'b010, '0);
    set_join(3'b100, '0);
    expect_join(3'b010, "second request while joining");
    start("join_disabled", 3'b011, 1'b0);
    cfg.enable = 1'b0;
    set_join(3'b100, '0);
    expect_join(3'b000, "disabled hub");

    // A join failure drops the slice with its reason, outside the policy count
    start("join_fail", 3'b011, 1'b0);
    set_join(3'b100, '0);
    request(7, 3'b100, VO_JOIN_FAIL);
    apply();
    expect_join(3'b000, "after the failure");
    expect_state(3'b011, 1'b0);
    step();
    step();
    if (evt_log.size() != 1 || evt_log[0].info[2:0] != 3'b100 || evt_log[0].info[6:4] != VO_JOIN_FAIL) begin
      fail("join failure event wrong");
    end

    // A memory timeout of the joining slice wins over its commit in the same cycle
    start("join_drop_at_commit", 3'b011, 1'b0);
    set_join(3'b100, '0);
    request(3, 3'b100, VO_MEM_TIMEOUT);
    join_live = 3'b100;
    apply();
    join_live = '0;
    expect_join(3'b000, "dropped at its commit");
    expect_state(3'b011, 1'b0);
    step();
    step();
    if (evt_log.size() != 1 || evt_log[0].info[6:4] != VO_MEM_TIMEOUT) begin
      fail("drop event wrong");
    end

    // A one-cycle reset in mid-operation clears the masks and the halt, driven at a falling
    // edge and then at a rising edge as a clocked testbench drives it
    start("reset_one_cycle", 3'b111, 1'b0);
    request(0, 3'b100, VO_MISCOMPARE);
    apply();
    expect_state(3'b011, 1'b0);
    rst_n = 1'b0;
    step();
    rst_n = 1'b1;
    expect_state(3'b000, 1'b0);
    step();
    step();
    expect_state(3'b000, 1'b0);

    start("reset_one_cycle_clocked", 3'b111, 1'b0);
    halt[0] = 1'b1;
    apply();
    expect_state(3'b111, 1'b1);
    @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    step();
    expect_state(3'b000, 1'b0);
    step();
    step();
    expect_state(3'b000, 1'b0);

    // Both copies of the mask return to work after the short reset
    cfg.enable = 1'b0;
    ctl.live_we = 1'b1;
    ctl.live_wdata = 3'b111;
    step();
    ctl.live_we = 1'b0;
    cfg.enable = 1'b1;
    request(4, 3'b001, VO_MEM_TIMEOUT);
    apply();
    expect_state(3'b110, 1'b0);

    // A commit for a slice that is not joining changes nothing
    start("commit_not_joining", 3'b011, 1'b0);
    set_join('0, 3'b100);
    expect_state(3'b011, 1'b0);

    // A forced fault in the second update copy
    start("fault_update_copy", 3'b111, 1'b1);
    fault_expected = 1'b1;
    force u_dut.live_b = 3'b000;
    step();
    step();
    if (check.rails[0] != 2'b00 && check.rails[0] != 2'b11) begin
      fail("rail did not flag the forced copy");
    end
    if (member.live_n != 3'b111) begin
      fail("the live complement does not follow the second update copy");
    end
    release u_dut.live_b;

    rst_n = 1'b0;
    step();
    if (errors == 0) begin
      $display("TEST PASSED tb_membership");
    end else begin
      $display("TEST FAILED tb_membership (%0d errors)", errors);
    end
    $finish;
  end

  // Fail on an unknown valid, ready, flag or halt, which the monitors would take as low
  logic [2:0] control_bits;

  assign control_bits = {
      ctl.halt_req,
      evt.evt.valid,
      check.fatal
  };

  always @(posedge clk) begin
    if (rst_n && $isunknown(control_bits)) begin
      fail($sformatf("unknown valid, ready, flag or halt: %b", control_bits));
    end
  end
endmodule
