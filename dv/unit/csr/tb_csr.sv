// Register block testbench

module tb_csr;
  import qtm_pkg::*;

  localparam int unsigned NumEvents = 5;
  localparam int unsigned NumCodes = 28;
  localparam int unsigned CountMax = 65535;
  localparam int unsigned WatchdogCycles = 400_000;

  // Register offsets and reset values, as the register guide gives them
  localparam bit [15:0] ID = 16'h000;
  localparam bit [15:0] CTRL = 16'h004;
  localparam bit [15:0] NODE_ID = 16'h008;
  localparam bit [15:0] INC_BASE = 16'h00C;
  localparam bit [15:0] LIVE = 16'h010;
  localparam bit [15:0] PROBATION = 16'h014;
  localparam bit [15:0] JOINING = 16'h018;
  localparam bit [15:0] STATUS = 16'h01C;
  localparam bit [15:0] SKEW_LIMIT = 16'h020;
  localparam bit [15:0] MEM_READ_TIMEOUT = 16'h024;
  localparam bit [15:0] MEM_WRITE_TIMEOUT = 16'h028;
  localparam bit [15:0] PIO_READ_TIMEOUT = 16'h02C;
  localparam bit [15:0] ACK_TIMEOUT = 16'h030;
  localparam bit [15:0] RETRY_LIMITS = 16'h034;
  localparam bit [15:0] LINK_STALL_LIMIT = 16'h038;
  localparam bit [15:0] HALT_CAUSE = 16'h03C;
  localparam bit [15:0] HALT_INFO = 16'h040;
  localparam bit [15:0] SLICE_CTL = 16'h044;
  localparam bit [15:0] DEST_CMD = 16'h048;
  localparam bit [15:0] TEST = 16'h04C;
  localparam bit [15:0] ACC_INDEX = 16'h050;
  localparam bit [15:0] ACC_FLAGS = 16'h054;
  localparam bit [15:0] ACC_BASE_LO = 16'h058;
  localparam bit [15:0] ACC_BASE_HI = 16'h05C;
  localparam bit [15:0] ACC_SIZE = 16'h060;
  localparam bit [15:0] ACC_CMD = 16'h064;
  localparam bit [15:0] PORT_CMD = 16'h068;
  localparam bit [15:0] FIRST_ERR = 16'h070;
  localparam bit [15:0] FIRST_ERR_INFO = 16'h074;
  localparam bit [15:0] FIRST_ERR_MASK = 16'h078;
  localparam bit [15:0] EVT_INDEX = 16'h080;
  localparam bit [15:0] EVT_COUNT = 16'h084;
  localparam bit [15:0] EVT_CLEAR = 16'h088;
  localparam bit [15:0] EVT_COUNTS = 16'h100;
  localparam bit [15:0] RING_BASE_LO = 16'h090;
  localparam bit [15:0] RING_BASE_HI = 16'h094;
  localparam bit [15:0] RING_SIZE = 16'h098;
  localparam bit [15:0] RDV_BASE_LO = 16'h09C;
  localparam bit [15:0] RDV_BASE_HI = 16'h0A0;
  localparam bit [31:0] RingSizeReset = 32'h40;
  localparam bit [31:0] MaskReset = 32'h0DFF_F30E;
  localparam bit [31:0] FatalCodes = (32'd1 << 21) | (32'd1 << 22) | (32'd1 << 23) | (32'd1 << 27);

  typedef struct {
    bit [15:0] offset;
    bit [31:0] reset_value;
    bit [31:0] rw_mask;
    bit limit;
    bit locked;
  } reg_desc_t;

  // Plain read-write registers
  reg_desc_t plain_regs[22] = '{
      '{CTRL, 32'h0, 32'h3, 1'b0, 1'b0},
      '{NODE_ID, 32'h0, 32'hFF, 1'b0, 1'b1},
      '{INC_BASE, 32'h0, 32'hFF, 1'b0, 1'b1},
      '{SKEW_LIMIT, 32'h6DDD0, 32'hFFFFF, 1'b1, 1'b0},
      '{MEM_READ_TIMEOUT, 32'h2000, 32'hFFFFF, 1'b1, 1'b0},
      '{MEM_WRITE_TIMEOUT, 32'h2000, 32'hFFFFF, 1'b1, 1'b0},
      '{PIO_READ_TIMEOUT, 32'h80000, 32'hFFFFF, 1'b1, 1'b0},
      '{ACK_TIMEOUT, 32'h1000, 32'hFFFFF, 1'b1, 1'b0},
      '{RETRY_LIMITS, 32'h303, 32'hF0F, 1'b0, 1'b0},
      '{LINK_STALL_LIMIT, 32'h1000, 32'hFFFFF, 1'b1, 1'b0},
      '{FIRST_ERR_MASK, MaskReset, 32'hFFFF_FFFF, 1'b0, 1'b0},
      '{TEST, 32'h0, 32'h1, 1'b0, 1'b0},
      '{ACC_INDEX, 32'h0, 32'h1FF, 1'b0, 1'b0},
      '{ACC_FLAGS, 32'h0, 32'hFFFF07, 1'b0, 1'b0},
      '{ACC_BASE_LO, 32'h0, 32'hFFFF_FFFF, 1'b0, 1'b0},
      '{ACC_BASE_HI, 32'h0, 32'hFF, 1'b0, 1'b0},
      '{ACC_SIZE, 32'h0, 32'hFF_FFFF, 1'b0, 1'b0},
      '{EVT_INDEX, 32'h0, 32'h1F, 1'b0, 1'b0},
      '{RING_BASE_LO, 32'h0, 32'hFFFF_FFF0, 1'b0, 1'b1},
      '{RING_BASE_HI, 32'h0, 32'hFF, 1'b0, 1'b1},
      '{RDV_BASE_LO, 32'h0, 32'hFFFF_FF80, 1'b0, 1'b1},
      '{RDV_BASE_HI, 32'h0, 32'hFF, 1'b0, 1'b1}
  };

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;
  int errors = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $error("watchdog: %0d cycles", cycle);
      $display("TEST FAILED tb_csr");
      $finish;
    end
  end

  // APB signals
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  // Unit interfaces
  cfg_t cfg;
  logic [NumSlices-1:0] force_clear;
  evt_t [NumEvents-1:0] evt_drive = '0;
  logic halt = 1'b0;

  logic [NumSlices-1:0] join_set;
  logic [NumSlices-1:0] join_started = '0;
  int join_sets = 0;
  logic [NumSlices-1:0] join_set_mask = '0;

  always @(posedge clk) begin
    if (rst_n && join_set != '0) begin
      join_sets++;
      join_set_mask = join_set;
    end
  end

  qtm_member_ctl_if member_ctl ();
  qtm_member_if member ();
  qtm_voteout_if sw_voteout ();
  qtm_slice_ctl_if slice0_ctl ();
  qtm_slice_ctl_if slice1_ctl ();
  qtm_slice_ctl_if slice2_ctl ();
  qtm_acc_prog_if acc_prog ();
  qtm_node_upd_if node_upd ();
  qtm_local_if local_regs ();
  qtm_rdv_regs_if rdv_regs ();
  qtm_port_ctl_if port0_ctl ();
  qtm_port_ctl_if port1_ctl ();
  qtm_check_if #(.Rails(1)) check ();

  // Codes of the voter's register access and event, as the voter sends them
  logic access_bad_parity = 1'b0;
  logic [NumSlices-1:0] access_bad_slice = '0;
  logic access_drop_valid_b = 1'b0;
  logic event_flip = 1'b0;
  logic local_valid_b;
  logic local_parity;
  logic [NumSlices-1:0] local_slice_parity;
  evt_t voter_evt_b;
  logic code_phase;
  logic [NumSlices:0][1:0] local_rails;
  logic [1:0] voter_evt_rail;

  assign local_valid_b = local_regs.req_valid && !access_drop_valid_b;
  assign local_parity = (^{local_regs.req_write, local_regs.req_addr, local_regs.req_wdata,
                           local_regs.req_strb}) ^ access_bad_parity;
  for (genvar s = 0; s < NumSlices; s++) begin : g_slice_parity
    assign local_slice_parity[s] = (^local_regs.req_slice_wdata[s]) ^ access_bad_slice[s];
  end
  assign voter_evt_b = evt_drive[0] ^ evt_t'(event_flip);

  always @(posedge clk) begin
    code_phase <= rst_n ? !code_phase : 1'b0;
  end

  qtm_csr #(
      .NumEvents(NumEvents)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .apb_psel(psel),
      .apb_penable(penable),
      .apb_pwrite(pwrite),
      .apb_paddr(paddr),
      .apb_pwdata(pwdata),
      .apb_pstrb(pstrb),
      .apb_pprot(pprot),
      .apb_pready(pready),
      .apb_prdata(prdata),
      .apb_pslverr(pslverr),
      .cfg_o(cfg),
      .member_ctl(member_ctl),
      .member(member),
      .sw_voteout(sw_voteout),
      .join_set_o(join_set),
      .join_started_i(join_started),
      .slice0_ctl(slice0_ctl),
      .slice1_ctl(slice1_ctl),
      .slice2_ctl(slice2_ctl),
      .force_clear_o(force_clear),
      .acc_prog(acc_prog),
      .node_upd(node_upd),
      .local_regs(local_regs),
      .rdv_regs(rdv_regs),
      .local_valid_b_i(local_valid_b),
      .local_parity_i(local_parity),
      .local_slice_parity_i(local_slice_parity),
      .voter_evt_b_i(voter_evt_b),
      .phase_i(code_phase),
      .phase_n_i(!code_phase),
      .local_rails_o(local_rails),
      .voter_evt_rail_o(voter_evt_rail),
      .port0_ctl(port0_ctl),
      .port1_ctl(port1_ctl),
      .evt_i(evt_drive),
      .halt_i(halt),
      .check(check)
  );

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  task automatic expect_eq(input string what, input logic [63:0] got, input logic [63:0] want);
    if (got !== want) begin
      fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, got, want));
    end
  endtask

  task automatic expect_cfg(input string what, input cfg_t want);
    if (cfg !== want) begin
      fail($sformatf("%s: got %p, expected %p", what, cfg, want));
    end
  endtask

  // Membership model
  logic [2:0] live_q = '0;
  logic [2:0] joining_q = '0;
  logic [2:0] probation_q = '0;
  logic halt_req = 1'b0;
  int live_writes = 0;

  assign member.live = live_q;
  assign member.joining = joining_q;
  assign member.probation = probation_q;
  assign member_ctl.halt_req = halt_req;

  always @(posedge clk) begin
    if (rst_n && member_ctl.live_we) begin
      live_writes++;
      if (cfg.enable) fail("live_we while enabled");
      live_q <= member_ctl.live_wdata;
    end
    if (rst_n && member_ctl.probation_we) begin
      probation_q <= member_ctl.probation_wdata;
    end
  end

  // Slice port model
  logic [2:0] soft_done = '0;
  logic [2:0] in_reset = '0;
  logic [2:0] slice_busy = '0;
  logic [2:0] hold_done = '0;
  int soft_reset_delay[3] = '{0, 0, 0};
  int force_clears[3] = '{0, 0, 0};
  bit fault_expected = 1'b0;
  int vote_outs[3] = '{0, 0, 0};

  assign slice0_ctl.soft_reset_done = soft_done[0];
  assign slice1_ctl.soft_reset_done = soft_done[1];
  assign slice2_ctl.soft_reset_done = soft_done[2];
  assign slice0_ctl.in_reset = in_reset[0];
  assign slice1_ctl.in_reset = in_reset[1];
  assign slice2_ctl.in_reset = in_reset[2];
  assign slice0_ctl.busy = slice_busy[0];
  assign slice1_ctl.busy = slice_busy[1];
  assign slice2_ctl.busy = slice_busy[2];

  logic [2:0] soft_req;
  assign soft_req = {
    slice2_ctl.soft_reset_req, slice1_ctl.soft_reset_req, slice0_ctl.soft_reset_req
  };

  always @(posedge clk) begin
    for (int s = 0; s < 3; s++) begin
      soft_done[s] <= 1'b0;
      if (rst_n && soft_req[s] && !soft_done[s] && !hold_done[s]) begin
        if (soft_reset_delay[s] == 0) begin
          soft_reset_delay[s] = 2 + $urandom_range(0, 4);
        end else if (soft_reset_delay[s] == 1) begin
          soft_done[s] <= 1'b1;
          soft_reset_delay[s] = 0;
        end else begin
          soft_reset_delay[s]--;
        end
      end
      if (rst_n && force_clear[s]) begin
        force_clears[s]++;
        if ((live_q[s] || joining_q[s]) && !fault_expected)
          fail($sformatf("force-clear of live or joining slice %0d", s));
      end
      if (rst_n && sw_voteout.req[s]) begin
        vote_outs[s]++;
        if (sw_voteout.reason[s] != VO_SOFTWARE) fail("vote-out reason");
      end
    end
    if (rst_n && sw_voteout.halt) fail("software vote-out asks for halt");
  end

  // Access table model
  acc_window_t table_entries[512];
  bit table_parity[512];
  int acc_busy_cycles = 0;
  int acc_read_cycles = 0;
  logic [8:0] acc_read_index;
  int commits = 0;
  logic table_busy = 1'b0;
  logic table_rd_valid = 1'b0;
  acc_window_t table_rd_data;
  logic table_rd_parity_err = 1'b0;
  logic force_busy = 1'b0;

  assign acc_prog.busy = table_busy || force_busy;
  assign acc_prog.rd_valid = table_rd_valid;
  assign acc_prog.rd_data = table_rd_data;
  assign acc_prog.rd_parity_err = table_rd_parity_err;

  initial begin
    for (int i = 0; i < 512; i++) begin
      table_entries[i] = '0;
      table_parity[i]  = 1'b0;
    end
  end

  always @(posedge clk) begin
    table_rd_valid <= 1'b0;
    if (rst_n && acc_prog.commit) begin
      if (table_busy || acc_read_cycles != 0) fail("commit while the table is busy");
      if (acc_prog.rd_req) fail("commit and read together");
      table_entries[acc_prog.index] = acc_prog.staged;
      table_parity[acc_prog.index]  = ^acc_prog.staged ^ acc_prog.inject_parity;
      commits++;
      acc_busy_cycles = 1 + $urandom_range(0, 3);
    end else if (acc_busy_cycles > 0) begin
      acc_busy_cycles--;
    end
    table_busy <= acc_busy_cycles > 0;
    if (rst_n && acc_prog.rd_req) begin
      if (table_busy || acc_read_cycles != 0) fail("read while the table is busy");
      acc_read_index  = acc_prog.index;
      acc_read_cycles = 1 + $urandom_range(0, 3);
    end else if (acc_read_cycles == 1) begin
      table_rd_valid <= 1'b1;
      table_rd_data <= table_entries[acc_read_index];
      table_rd_parity_err <= (^table_entries[acc_read_index]) != table_parity[acc_read_index];
      acc_read_cycles = 0;
    end else if (acc_read_cycles > 1) begin
      acc_read_cycles--;
    end
  end

  // Destination table model
  typedef struct packed {
    logic [1:0] op;
    logic [7:0] node;
    logic port;
  } dest_cmd_t;
  dest_cmd_t dest_seen[$];
  logic dest_ready = 1'b0;
  logic dest_hold = 1'b0;

  assign node_upd.ready = dest_ready && !dest_hold;

  always @(negedge clk) dest_ready <= ($urandom_range(0, 3) == 0);

  always @(posedge clk) begin
    if (rst_n && node_upd.valid && node_upd.ready) begin
      dest_seen.push_back('{op: node_upd.op, node: node_upd.node, port: node_upd.port});
    end
  end

  // Interrupt unit model: consumer and producer indices, the open round and the rendezvous words
  logic [15:0] producer = '0;
  logic [15:0] consumer = '0;
  logic round_busy = 1'b0;
  bit slice_copies = 1'b0;
  int consumer_writes = 0;
  logic [15:0] last_consumer_wdata;
  int proposal_writes = 0;
  logic [1:0] last_proposal_word;
  logic [7:0] last_proposal_strb;
  logic [2:0][63:0] last_proposal_wdata;
  logic [1:0] port_down = 2'b00;
  int port_ups[2] = '{0, 0};

  assign rdv_regs.producer = producer;
  assign rdv_regs.consumer = consumer;
  assign rdv_regs.round_busy = round_busy;
  assign port0_ctl.down = port_down[0];
  assign port1_ctl.down = port_down[1];

  always @(posedge clk) begin
    if (rst_n && rdv_regs.consumer_we) begin
      consumer_writes++;
      last_consumer_wdata = rdv_regs.consumer_wdata;
      consumer <= rdv_regs.consumer_wdata;
    end
    if (rst_n && rdv_regs.proposal_we) begin
      if (round_busy) fail("rendezvous word written while a round is open");
      proposal_writes++;
      last_proposal_word = rdv_regs.proposal_word;
      last_proposal_strb = rdv_regs.proposal_strb;
      last_proposal_wdata = rdv_regs.proposal_wdata;
    end
    if (rst_n && port0_ctl.up_req) port_ups[0]++;
    if (rst_n && port1_ctl.up_req) port_ups[1]++;
  end

  // Local request driver
  logic local_req_valid = 1'b0;
  logic local_req_write = 1'b0;
  logic [11:0] local_req_addr = '0;
  logic [63:0] local_req_wdata = '0;
  logic [7:0] local_req_strb = '0;

  assign local_regs.req_valid = local_req_valid;
  assign local_regs.req_write = local_req_write;
  assign local_regs.req_addr = local_req_addr;
  assign local_regs.req_wdata = local_req_wdata;
  logic [2:0][63:0] own_copies = '0;
  assign local_regs.req_slice_wdata = slice_copies ? own_copies : {3{~local_req_wdata}};
  assign local_regs.req_strb = local_req_strb;

  task automatic local_access(input bit write, input logic [11:0] addr, input logic [63:0] data,
                              input logic [7:0] strb, output logic [63:0] rdata, output logic err);
    @(negedge clk);
    local_req_valid = 1'b1;
    local_req_write = write;
    local_req_addr  = addr;
    local_req_wdata = data;
    local_req_strb  = strb;
    do @(posedge clk); while (!local_regs.req_ready);
    @(negedge clk);
    local_req_valid = 1'b0;
    if (!local_regs.rsp_valid) fail("local response not one cycle after the request");
    rdata = local_regs.rsp_rdata;
    err   = local_regs.rsp_err;
  endtask

  // APB driver, checks the single wait state
  int unsigned last_write_edge;

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'h0;
    pprot = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    if (pready !== 1'b0) fail($sformatf("pready in the first access cycle at 0x%0h", addr));
    @(posedge clk);
    if (pready !== 1'b1)
      fail($sformatf("pready missing in the second access cycle at 0x%0h", addr));
    rdata = prdata;
    err = pslverr;
    last_write_edge = cycle;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    if ($urandom_range(0, 1) == 0) @(negedge clk);
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data,
                    input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    logic err;
    apb(1'b1, addr, data, strb, unused, err);
    if (err) fail($sformatf("pslverr on write to 0x%0h", addr));
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data);
    logic err;
    apb(1'b0, addr, 32'h0, 4'h0, data, err);
    if (err) fail($sformatf("pslverr on read of 0x%0h", addr));
  endtask

  task automatic rd_expect(input logic [15:0] addr, input logic [31:0] want, input string what);
    logic [31:0] got;
    rd(addr, got);
    expect_eq(what, got, want);
  endtask

  // Reference model of the counters and the first-error capture
  int model_count[32];
  int pending_increment[32];
  bit [31:0] model_mask = MaskReset;
  bit [4:0] model_index = '0;
  bit model_valid = 1'b0;
  bit model_more = 1'b0;
  bit [4:0] model_code = '0;
  bit [7:0] model_source = '0;
  bit [23:0] model_info = '0;
  bit model_fatal = 1'b0;
  bit [4:0] model_fatal_code = '0;
  bit [7:0] model_fatal_source = '0;
  bit [23:0] model_fatal_info = '0;

  typedef struct {
    bit found;
    bit several;
    bit [4:0] code;
    bit [7:0] source;
    bit [23:0] info;
  } pick_t;
  pick_t error_stage;
  pick_t fatal_stage;

  function automatic pick_t pick(input bit [31:0] select);
    pick_t result;
    result = '{default: 0};
    for (int source = 0; source < NumEvents; source++) begin
      if (evt_drive[source].valid && evt_drive[source].code != 0 && select[evt_drive[source].code]) begin
        if (result.found) begin
          result.several = 1'b1;
        end else begin
          result.found  = 1'b1;
          result.code   = evt_drive[source].code;
          result.source = 8'(source);
          result.info   = evt_drive[source].info;
        end
      end
    end
    return result;
  endfunction

  function automatic void reset_model();
    for (int code = 0; code < 32; code++) begin
      model_count[code] = 0;
      pending_increment[code] = 0;
    end
    error_stage = '{default: 0};
    fatal_stage = '{default: 0};
    model_mask = MaskReset;
    model_index = '0;
    model_valid = 1'b0;
    model_more = 1'b0;
    model_code = '0;
    model_source = '0;
    model_info = '0;
    model_fatal = 1'b0;
    model_fatal_code = '0;
    model_fatal_source = '0;
    model_fatal_info = '0;
  endfunction

  initial reset_model();

  always @(posedge clk) begin
    bit apb_write;
    bit [31:0] lane_mask;
    bit [31:0] clear;
    bit first_clear;
    int increment[32];
    if (!rst_n) begin
      reset_model();
    end else begin
      apb_write = psel && penable && pready && pwrite && !pslverr;
      for (int lane = 0; lane < 4; lane++) lane_mask[8*lane+:8] = {8{pstrb[lane]}};
      clear = '0;
      first_clear = 1'b0;
      if (apb_write) begin
        if (paddr >= EVT_COUNTS && paddr < EVT_COUNTS + 16'h80) clear[paddr[6:2]] = 1'b1;
        if (paddr == EVT_COUNT) clear[model_index] = 1'b1;
        if (paddr == EVT_CLEAR && pwdata[0] && pstrb[0]) clear = '1;
        if (paddr == FIRST_ERR && pwdata[31] && pstrb[3]) first_clear = 1'b1;
      end

      // Counters
      for (int code = 0; code < 32; code++) increment[code] = 0;
      for (int source = 0; source < NumEvents; source++) begin
        if (evt_drive[source].valid && evt_drive[source].code != 0 && evt_drive[source].code < NumCodes) begin
          increment[evt_drive[source].code]++;
        end
      end
      for (int code = 1; code < NumCodes; code++) begin
        if (clear[code]) model_count[code] = pending_increment[code];
        else model_count[code] = model_count[code] + pending_increment[code];
        if (model_count[code] > CountMax) model_count[code] = CountMax;
        pending_increment[code] = increment[code];
      end

      // First error
      if (first_clear || !model_valid) begin
        model_valid = error_stage.found;
        model_more  = error_stage.several;
        if (error_stage.found) begin
          model_code   = error_stage.code;
          model_source = error_stage.source;
          model_info   = error_stage.info;
        end
      end else if (error_stage.found) begin
        model_more = 1'b1;
      end
      if (!model_fatal && fatal_stage.found) begin
        model_fatal        = 1'b1;
        model_fatal_code   = fatal_stage.code;
        model_fatal_source = fatal_stage.source;
        model_fatal_info   = fatal_stage.info;
      end
      error_stage = pick(model_mask);
      fatal_stage = pick(FatalCodes);

      // Register writes seen by the model
      if (apb_write && paddr == FIRST_ERR_MASK)
        model_mask = (model_mask & ~lane_mask) | (pwdata & lane_mask);
      if (apb_write && paddr == EVT_INDEX && pstrb[0]) model_index = pwdata[4:0];
    end
  end

  // Parity events that the register block logs as its own source
  evt_t csr_evt;
  int parity_events = 0;
  logic [23:0] parity_event_info = '0;

  assign csr_evt = dut.evt_logged[NumEvents];

  always @(posedge clk) begin
    if (rst_n && csr_evt.valid) begin
      parity_events++;
      parity_event_info <= csr_evt.info;
      if (csr_evt.code != EVT_PARITY_FATAL) fail("register block event code");
    end
  end

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic quiet_events();
    @(negedge clk);
    evt_drive = '0;
    idle(3);
  endtask

  task automatic check_counters(input string what);
    logic [31:0] got;
    for (int code = 0; code < 32; code++) begin
      rd(EVT_COUNTS + 16'(4 * code), got);
      expect_eq($sformatf("%s: counter %0d", what, code), got,
                (code == 0 || code >= NumCodes) ? 0 : model_count[code]);
    end
  endtask

  task automatic check_first_error(input string what);
    logic [31:0] got;
    rd(FIRST_ERR, got);
    expect_eq({what, ": FIRST_ERR"}, got, {
              model_valid, model_more, 14'h0, model_source, 3'h0, model_code});
    rd(FIRST_ERR_INFO, got);
    expect_eq({what, ": FIRST_ERR_INFO"}, got, {8'h0, model_info});
  endtask

  // Random event source
  task automatic random_events(input int cycles, input int percent, input bit [4:0] only_code = 0);
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      for (int source = 0; source < NumEvents; source++) begin
        evt_drive[source].valid = $urandom_range(0, 99) < percent;
        evt_drive[source].code =
            evt_code_e'(only_code != 0 ? only_code : 5'($urandom_range(0, 31)));
        // Keep fatal codes for the halt test, because the halt cause holds until reset
        if (only_code == 0 && FatalCodes[evt_drive[source].code]) evt_drive[source].code = EVT_NONE;
        evt_drive[source].info = 24'($urandom);
      end
    end
    @(negedge clk);
    evt_drive = '0;
  endtask

  // Test steps
  task automatic test_reset_values();
    logic [31:0] got;
    $display("[%0d] reset values", cycle);
    rd_expect(ID, 32'h5154_0100, "ID");
    foreach (plain_regs[i]) begin
      rd_expect(plain_regs[i].offset, plain_regs[i].reset_value, $sformatf(
                "reset of 0x%0h", plain_regs[i].offset));
    end
    rd_expect(LIVE, 32'h0, "LIVE reset");
    rd_expect(PROBATION, 32'h0, "PROBATION reset");
    rd_expect(JOINING, 32'h0, "JOINING reset");
    rd_expect(STATUS, 32'h0, "STATUS reset");
    rd_expect(HALT_CAUSE, 32'h0, "HALT_CAUSE reset");
    rd_expect(HALT_INFO, 32'h0, "HALT_INFO reset");
    rd_expect(SLICE_CTL, 32'h0, "SLICE_CTL reset");
    rd_expect(DEST_CMD, 32'h0, "DEST_CMD reset");
    rd_expect(ACC_CMD, 32'h0, "ACC_CMD reset");
    rd_expect(FIRST_ERR, 32'h0, "FIRST_ERR reset");
    rd_expect(FIRST_ERR_INFO, 32'h0, "FIRST_ERR_INFO reset");
    rd_expect(EVT_COUNT, 32'h0, "EVT_COUNT reset");
    rd_expect(EVT_CLEAR, 32'h0, "EVT_CLEAR reset");
    rd_expect(RING_SIZE, RingSizeReset, "RING_SIZE reset");
    rd_expect(PORT_CMD, 32'(port_down), "PORT_CMD reset");
    for (int code = 0; code < 32; code++) begin
      rd_expect(EVT_COUNTS + 16'(4 * code), 32'h0, $sformatf("counter %0d reset", code));
    end
    expect_cfg("cfg reset", {
               1'b0,
               1'b0,
               8'h0,
               8'h0,
               20'h6DDD0,
               20'h02000,
               20'h02000,
               20'h80000,
               20'h1000,
               4'h3,
               4'h3,
               20'h1000
               });
    expect_eq("check.fatal after reset", check.fatal, 1'b0);
    expect_eq("check.rails after reset", check.rails, 2'b01);
    expect_eq("acc_prog outputs after reset", {
              acc_prog.commit, acc_prog.rd_req, acc_prog.inject_parity}, 3'b000);
    expect_eq("node_upd.valid after reset", node_upd.valid, 1'b0);
    expect_eq("soft reset requests after reset", soft_req, 3'b000);
    rd(ID, got);
  endtask

  task automatic test_read_write();
    logic [31:0] value;
    logic [31:0] want;
    logic [31:0] got;
    logic [ 3:0] strb;
    logic [31:0] lane_mask;
    $display("[%0d] read and write of plain registers", cycle);
    for (int round = 0; round < 6; round++) begin
      foreach (plain_regs[i]) begin
        logic [31:0] previous;
        rd(plain_regs[i].offset, previous);
        value = $urandom;
        strb  = (round < 3) ? 4'hF : 4'($urandom);
        for (int lane = 0; lane < 4; lane++) lane_mask[8*lane+:8] = {8{strb[lane]}};
        want = ((previous & ~lane_mask) | (value & lane_mask)) & plain_regs[i].rw_mask;
        if (plain_regs[i].limit && want == 0) want = previous;
        if (plain_regs[i].offset == TEST) want = previous;
        if (plain_regs[i].offset == CTRL) want[0] = 1'b0;
        if (plain_regs[i].offset == TEST) continue;
        if (plain_regs[i].offset == CTRL) value[0] = 1'b0;
        wr(plain_regs[i].offset, value, strb);
        rd_expect(plain_regs[i].offset, want, $sformatf("read back of 0x%0h", plain_regs[i].offset
                  ));
      end
    end

    $display("[%0d] zero limits are ignored", cycle);
    wr(SKEW_LIMIT, 32'h1234);
    wr(SKEW_LIMIT, 32'h0);
    rd_expect(SKEW_LIMIT, 32'h1234, "SKEW_LIMIT after a zero write");
    wr(SKEW_LIMIT, 32'hFFF0_0000);
    rd_expect(SKEW_LIMIT, 32'h1234, "SKEW_LIMIT after a write of only unused bits");

    $display("[%0d] configuration output", cycle);
    wr(NODE_ID, 32'h5A);
    wr(INC_BASE, 32'hC3);
    wr(SKEW_LIMIT, 32'h11111);
    wr(MEM_READ_TIMEOUT, 32'h22222);
    wr(MEM_WRITE_TIMEOUT, 32'h33333);
    wr(PIO_READ_TIMEOUT, 32'h44444);
    wr(ACK_TIMEOUT, 32'h55555);
    wr(RETRY_LIMITS, 32'h0000_0A05);
    wr(LINK_STALL_LIMIT, 32'h66666);
    wr(CTRL, 32'h2);
    idle(1);
    expect_cfg("cfg after writes", {
               1'b0,
               1'b1,
               8'h5A,
               8'hC3,
               20'h11111,
               20'h22222,
               20'h33333,
               20'h44444,
               20'h55555,
               4'h5,
               4'hA,
               20'h66666
               });

    $display("[%0d] unmapped and misaligned offsets", cycle);
    for (int i = 0; i < 40; i++) begin
      logic [15:0] addr;
      logic err;
      bit mapped;
      addr = (i < 8) ? 16'(16'h8C + 4 * i) : 16'($urandom);
      if (i == 8) addr = 16'h0005;
      if (i == 9) addr = 16'h0182;
      if (i == 10) addr = 16'h0180;
      if (i == 11) addr = 16'h006C;
      if (i == 12) addr = 16'h00A4;
      if (i == 13) addr = 16'h008C;
      mapped = addr[1:0] == 0 && (addr <= 16'h068 || (addr >= 16'h070 && addr <= 16'h088 && addr != 16'h07C)
                                  || (addr >= 16'h090 && addr <= 16'h0A0) || (addr >= 16'h100 && addr < 16'h180));
      if (mapped) continue;
      apb(1'b0, addr, 32'h0, 4'h0, got, err);
      expect_eq($sformatf("pslverr on read of 0x%0h", addr), err, 1'b1);
      expect_eq($sformatf("prdata on read of 0x%0h", addr), got, 32'h0);
      apb(1'b1, addr, 32'hFFFF_FFFF, 4'hF, got, err);
      expect_eq($sformatf("pslverr on write to 0x%0h", addr), err, 1'b1);
    end

    $display("[%0d] read-only registers ignore writes", cycle);
    wr(ID, 32'h0);
    rd_expect(ID, 32'h5154_0100, "ID after write");
    wr(JOINING, 32'h7);
    rd_expect(JOINING, 32'h0, "JOINING after write");
    wr(STATUS, 32'hFFFF_FFFF);
    rd_expect(HALT_CAUSE, 32'h0, "HALT_CAUSE after STATUS write");
    wr(HALT_CAUSE, 32'hFFFF_FFFF);
    rd_expect(HALT_CAUSE, 32'h0, "HALT_CAUSE after write");
    wr(FIRST_ERR_INFO, 32'hFFFF_FFFF);
    rd_expect(FIRST_ERR_INFO, 32'h0, "FIRST_ERR_INFO after write");
    expect_eq("check.fatal after writes", check.fatal, 1'b0);
    wr(FIRST_ERR_MASK, MaskReset);
  endtask

  task automatic test_enable_lock();
    int writes_before;
    $display("[%0d] NODE_ID, INC_BASE and LIVE only while disabled", cycle);
    wr(LIVE, 32'h5);
    idle(2);
    rd_expect(LIVE, 32'h5, "LIVE after a write while disabled");
    rd_expect(STATUS, 32'h0000_2005, "STATUS with slices 0 and 2 live");
    wr(NODE_ID, 32'h11);
    wr(INC_BASE, 32'h22);
    wr(CTRL, 32'h1);
    writes_before = live_writes;
    wr(LIVE, 32'h7);
    wr(NODE_ID, 32'h33);
    wr(INC_BASE, 32'h44);
    idle(2);
    expect_eq("live_we while enabled", live_writes, writes_before);
    rd_expect(LIVE, 32'h5, "LIVE after a write while enabled");
    rd_expect(NODE_ID, 32'h11, "NODE_ID after a write while enabled");
    rd_expect(INC_BASE, 32'h22, "INC_BASE after a write while enabled");
    rd_expect(STATUS, 32'h0000_A005, "STATUS while enabled");
    expect_eq("cfg.enable", cfg.enable, 1'b1);
    expect_eq("cfg.node_id", cfg.node_id, 8'h11);

    $display("[%0d] probation writes pass through while enabled", cycle);
    wr(PROBATION, 32'h6);
    idle(2);
    rd_expect(PROBATION, 32'h6, "PROBATION");
    rd_expect(STATUS, 32'h0000_A605, "STATUS with probation");
    wr(PROBATION, 32'h0, 4'h0);
    rd_expect(PROBATION, 32'h6, "PROBATION after a write with no strobes");
    wr(CTRL, 32'h0);
    wr(LIVE, 32'h7);
    idle(2);
    rd_expect(STATUS, 32'h0000_3607, "STATUS in TMR");
    wr(PROBATION, 32'h0);
  endtask

  task automatic test_slice_control();
    logic [31:0] got;
    int clears_before[3];
    int vote_outs_before[3];
    $display("[%0d] slice control", cycle);
    live_q = 3'b011;
    joining_q = 3'b100;
    foreach (clears_before[s]) begin
      clears_before[s] = force_clears[s];
      vote_outs_before[s] = vote_outs[s];
    end

    // Refuse soft reset and force-clear of live or joining slices
    wr(SLICE_CTL, 32'h0003_0303);
    idle(3);
    expect_eq("soft reset of live or joining slices", soft_req, 3'b000);
    foreach (clears_before[s])
      expect_eq($sformatf("force-clear of slice %0d", s), force_clears[s], clears_before[s]);
    rd_expect(SLICE_CTL, 32'h0, "SLICE_CTL after refused commands");

    // Vote out slice 1 by software
    wr(SLICE_CTL, 32'h0000_0400);
    idle(2);
    expect_eq("vote-outs of slice 1", vote_outs[1], vote_outs_before[1] + 1);
    expect_eq("vote-outs of slice 0", vote_outs[0], vote_outs_before[0]);
    expect_eq("vote-outs of slice 2", vote_outs[2], vote_outs_before[2]);

    // Soft reset of a fenced slice stays pending until done
    live_q = 3'b011;
    joining_q = 3'b000;
    hold_done[2] = 1'b1;
    in_reset = 3'b100;
    slice_busy = 3'b100;
    wr(SLICE_CTL, 32'h0001_0000);
    idle(10);
    expect_eq("soft reset request of slice 2", soft_req, 3'b100);
    rd_expect(SLICE_CTL, 32'h0031_0000, "SLICE_CTL with slice 2 pending");
    wr(SLICE_CTL, 32'h0002_0000);
    idle(2);
    expect_eq("force-clear of slice 2", force_clears[2], clears_before[2] + 1);
    hold_done[2] = 1'b0;
    idle(12);
    expect_eq("soft reset request after done", soft_req, 3'b000);
    in_reset   = 3'b000;
    slice_busy = 3'b000;
    rd_expect(SLICE_CTL, 32'h0, "SLICE_CTL after the soft reset");

    // Strobes select the slice bytes
    live_q = 3'b000;
    wr(SLICE_CTL, 32'h0101_0101, 4'b0010);
    idle(2);
    expect_eq("soft reset through lane 1 only", soft_req & 3'b101, 3'b000);
    idle(12);
    expect_eq("soft reset of slice 1 done", soft_req, 3'b000);
    live_q = 3'b111;
    rd(SLICE_CTL, got);
  endtask

  // Ask for a join and report whether the register block passed it on
  task automatic try_join(input logic [31:0] mask, input bit want, input string what);
    int count_before = join_sets;
    wr(JOINING, mask);
    idle(3);
    if (want) begin
      expect_eq({what, ": join requests"}, join_sets, count_before + 1);
      expect_eq({what, ": join mask"}, join_set_mask, mask[2:0]);
    end else begin
      expect_eq({what, ": join requests"}, join_sets, count_before);
    end
  endtask

  task automatic soft_reset_slice(input int slice);
    wr(SLICE_CTL, 32'h1 << (8 * slice));
    idle(12);
    expect_eq("soft reset done before a join", soft_req[slice], 1'b0);
  endtask

  task automatic test_join();
    logic [2:0] live_before = live_q;
    $display("[%0d] join requests", cycle);
    wr(CTRL, 32'h0);
    idle(2);
    live_q = 3'b011;
    joining_q = 3'b000;

    // Refuse a slice that has had no soft reset, and any request while disabled
    wr(CTRL, 32'h1);
    try_join(32'h4, 0, "no soft reset");
    soft_reset_slice(2);
    wr(CTRL, 32'h0);
    try_join(32'h4, 0, "hub disabled");
    wr(CTRL, 32'h1);

    // Refuse two slices at once, a live slice, a request beside a joining slice and a halted hub
    try_join(32'h6, 0, "two slices");
    try_join(32'h1, 0, "live slice");
    joining_q = 3'b010;
    live_q = 3'b001;
    try_join(32'h4, 0, "another slice joining");
    joining_q = 3'b000;
    live_q = 3'b011;
    halt = 1'b1;
    try_join(32'h4, 0, "halted hub");
    halt = 1'b0;

    // Pass on a valid request, then report the mask and join-started
    try_join(32'h4, 1, "valid request");
    joining_q = 3'b100;
    rd_expect(JOINING, 32'h04, "JOINING while joining");
    join_started = 3'b100;
    rd_expect(JOINING, 32'h44, "JOINING after join-started");
    rd_expect(STATUS, 32'h0000_a043, "STATUS while slice 2 joins");

    // A dropped slice needs a new soft reset before it can join again
    joining_q = 3'b000;
    join_started = 3'b000;
    idle(2);
    try_join(32'h4, 0, "dropped slice without a new soft reset");
    soft_reset_slice(2);
    try_join(32'h4, 1, "dropped slice after a new soft reset");
    rd_expect(JOINING, 32'h00, "JOINING once the slice is neither joining nor started");
    wr(CTRL, 32'h0);
    live_q = live_before;
  endtask

  task automatic test_dest_cmd();
    dest_cmd_t cmd;
    logic [31:0] got;
    $display("[%0d] destination commands", cycle);
    dest_seen.delete();
    for (int i = 0; i < 20; i++) begin
      logic [7:0] node;
      logic port;
      logic reset;
      node = 8'($urandom);
      port = 1'($urandom);
      reset = 1'($urandom);
      dest_hold = (i % 2) == 0;
      wr(DEST_CMD, {22'h0, reset, port, node});
      // A second command while busy is ignored
      if (dest_hold) begin
        rd(DEST_CMD, got);
        expect_eq("DEST_CMD busy while held", got[31], 1'b1);
        wr(DEST_CMD, {22'h0, ~reset, ~port, ~node});
        dest_hold = 1'b0;
      end
      do rd(DEST_CMD, got); while (got[31]);
      expect_eq("DEST_CMD fields", got, {22'h0, reset, port, node});
      expect_eq("commands taken", dest_seen.size(), 1);
      if (dest_seen.size() > 0) begin
        cmd = dest_seen.pop_front();
        expect_eq("destination op", cmd.op, reset ? 2'd2 : 2'd0);
        expect_eq("destination node", cmd.node, node);
        expect_eq("destination port", cmd.port, port);
      end
    end
  endtask

  task automatic acc_wait();
    logic [31:0] got;
    do rd(ACC_CMD, got); while (got[8]);
  endtask

  task automatic test_access_table();
    acc_window_t window;
    acc_window_t written[int];
    logic [31:0] got;
    int commits_before;
    $display("[%0d] access table programming", cycle);
    for (int i = 0; i < 24; i++) begin
      int index;
      index  = (i < 2) ? i * 511 : $urandom_range(0, 511);
      window = acc_window_t'($bits(acc_window_t)'({$urandom, $urandom, $urandom}));
      wr(ACC_INDEX, 32'(index));
      wr(ACC_FLAGS, {
         8'h0, window.src_mask, window.src_node, 5'h0, window.wr, window.rd, window.valid});
      wr(ACC_BASE_LO, window.base[31:0]);
      wr(ACC_BASE_HI, 32'(window.base[39:32]));
      wr(ACC_SIZE, 32'(window.size));
      wr(ACC_CMD, 32'h1);
      acc_wait();
      written[index] = window;
      expect_eq("committed window", table_entries[index], window);
      expect_eq("committed parity", table_parity[index], ^window);
    end

    $display("[%0d] access table read-back", cycle);
    foreach (written[index]) begin
      wr(ACC_FLAGS, 32'h0);
      wr(ACC_INDEX, 32'(index));
      wr(ACC_CMD, 32'h2);
      acc_wait();
      window = written[index];
      rd_expect(ACC_FLAGS, {
                8'h0, window.src_mask, window.src_node, 5'h0, window.wr, window.rd, window.valid},
                "read-back flags");
      rd_expect(ACC_BASE_LO, window.base[31:0], "read-back base low");
      rd_expect(ACC_BASE_HI, 32'(window.base[39:32]), "read-back base high");
      rd_expect(ACC_SIZE, 32'(window.size), "read-back size");
      rd_expect(ACC_CMD, 32'h0, "read-back parity good");
    end

    $display("[%0d] access table parity injection and repair", cycle);
    wr(ACC_INDEX, 32'd7);
    wr(ACC_FLAGS, 32'h00FF_2107);
    wr(ACC_CMD, 32'h4);
    rd_expect(ACC_CMD, 32'h4, "inject bit armed");
    wr(ACC_CMD, 32'h5);
    acc_wait();
    rd_expect(ACC_CMD, 32'h0, "inject bit cleared by the commit");
    expect_eq("injected parity", table_parity[7], !(^table_entries[7]));
    wr(ACC_FLAGS, 32'h0);
    wr(ACC_CMD, 32'h2);
    acc_wait();
    rd_expect(ACC_CMD, 32'h200, "parity error on read-back");
    rd_expect(ACC_FLAGS, 32'h00FF_2107, "flags loaded by the read-back");
    wr(ACC_CMD, 32'h1);
    acc_wait();
    expect_eq("repaired parity", table_parity[7], ^table_entries[7]);
    wr(ACC_CMD, 32'h2);
    acc_wait();
    rd_expect(ACC_CMD, 32'h0, "parity good after the repair");

    $display("[%0d] access table busy blocks staging", cycle);
    commits_before = commits;
    table_busy = 1'b0;
    wr(ACC_INDEX, 32'd9);
    wr(ACC_FLAGS, 32'h1);
    force_busy = 1'b1;
    wr(ACC_INDEX, 32'd10);
    wr(ACC_FLAGS, 32'h3);
    wr(ACC_CMD, 32'h3);
    rd_expect(ACC_CMD, 32'h100, "busy while the table is busy");
    force_busy = 1'b0;
    idle(2);
    rd_expect(ACC_INDEX, 32'd9, "index held while busy");
    rd_expect(ACC_FLAGS, 32'h1, "flags held while busy");
    expect_eq("commits while busy", commits, commits_before);
    wr(ACC_CMD, 32'h3);
    acc_wait();
    expect_eq("commit and read together does one commit", commits, commits_before + 1);
    expect_eq("window 9", table_entries[9].valid, 1'b1);
  endtask

  task automatic test_counters();
    logic [31:0] got;
    int start;
    $display("[%0d] event counters", cycle);
    random_events(400, 30);
    quiet_events();
    check_counters("random events");

    // Indexed reads and clears
    for (int code = 0; code < 32; code += 3) begin
      wr(EVT_INDEX, 32'(code));
      rd_expect(EVT_COUNT, (code == 0 || code >= NumCodes) ? 0 : 32'(model_count[code]), $sformatf(
                "indexed counter %0d", code));
    end
    wr(EVT_INDEX, 32'd5);
    wr(EVT_COUNT, 32'h0);
    wr(EVT_COUNTS + 16'd8, 32'h0);
    idle(2);
    check_counters("after indexed and block clears");
    rd_expect(EVT_COUNTS + 16'd20, 32'h0, "counter 5 cleared");
    rd_expect(EVT_COUNTS + 16'd8, 32'h0, "counter 2 cleared");

    // A clear under traffic keeps the events of the cycle before it completes
    fork
      random_events(40, 100, 5'd11);
      begin
        idle(15);
        wr(EVT_COUNTS + 16'd44, 32'h0);
      end
    join
    quiet_events();
    check_counters("clear under traffic");
    got = 0;
    rd(EVT_COUNTS + 16'd44, got);
    if (got == 0 || got >= 40 * NumEvents)
      fail($sformatf("counter 11 after a clear under traffic: %0d", got));

    // Clear all
    wr(EVT_CLEAR, 32'h1);
    idle(2);
    check_counters("after clear all");

    // Saturation
    $display("[%0d] counter saturation", cycle);
    start = cycle;
    random_events(65535 / NumEvents + 20, 100, 5'd4);
    quiet_events();
    rd_expect(EVT_COUNTS + 16'd16, 32'hFFFF, "saturated counter 4");
    check_counters("saturation");
    random_events(10, 100, 5'd4);
    quiet_events();
    rd_expect(EVT_COUNTS + 16'd16, 32'hFFFF, "counter 4 stays saturated");
    wr(EVT_CLEAR, 32'h1);
    idle(2);
    check_counters("after the second clear all");
  endtask

  task automatic test_first_error();
    $display("[%0d] first-error capture", cycle);
    check_first_error("after the counter test");
    wr(FIRST_ERR, 32'h8000_0000);
    check_first_error("after the first clear");

    // Events outside the mask are not captured
    random_events(20, 50, 5'd4);
    quiet_events();
    check_first_error("duplicates only");
    expect_eq("no capture of non-errors", model_valid, 1'b0);

    // One error, then more
    @(negedge clk);
    evt_drive[3] = '{valid: 1'b1, code: EVT_MISCOMPARE, info: 24'hABCDEF};
    @(negedge clk);
    evt_drive = '0;
    quiet_events();
    check_first_error("first miscompare");
    expect_eq("captured", model_valid, 1'b1);
    random_events(30, 40);
    quiet_events();
    check_first_error("after more events");

    // Clear and capture again; two sources in one cycle pick the lowest
    wr(FIRST_ERR, 32'h8000_0000);
    check_first_error("after clear");
    @(negedge clk);
    evt_drive[4] = '{valid: 1'b1, code: EVT_CRC, info: 24'h000444};
    evt_drive[1] = '{valid: 1'b1, code: EVT_MEM_ERROR, info: 24'h000111};
    @(negedge clk);
    evt_drive = '0;
    quiet_events();
    check_first_error("two sources");
    rd_expect(FIRST_ERR, 32'hC000_0113, "two sources in one cycle");

    // Mask rewritten to catch duplicates only
    wr(FIRST_ERR_MASK, 32'h10);
    wr(FIRST_ERR, 32'h8000_0000);
    random_events(10, 30, 5'd16);
    quiet_events();
    check_first_error("miscompares masked");
    random_events(10, 30, 5'd4);
    quiet_events();
    check_first_error("duplicates with the new mask");

    // Clear under traffic
    fork
      random_events(30, 20);
      begin
        idle(12);
        wr(FIRST_ERR, 32'h8000_0000);
      end
    join
    quiet_events();
    check_first_error("clear under traffic");
    wr(FIRST_ERR_MASK, MaskReset);
    wr(FIRST_ERR, 32'h8000_0000, 4'h7);
    check_first_error("clear without the top strobe does nothing");
  endtask

  task automatic test_halt_and_parity();
    logic [31:0] got;
    logic [63:0] rdata;
    logic err;
    int events_before;
    logic [11:0] reserved[4] = '{12'h010, 12'h120, 12'h188, 12'h1F8};
    $display("[%0d] halt cause", cycle);
    rd_expect(HALT_CAUSE, 32'h0, "HALT_CAUSE before halt");
    @(negedge clk);
    evt_drive[2] = '{valid: 1'b1, code: EVT_TWORAIL, info: 24'h00BEEF};
    evt_drive[0] = '{valid: 1'b1, code: EVT_RETRY, info: 24'h000001};
    @(negedge clk);
    evt_drive = '0;
    evt_drive[1] = '{valid: 1'b1, code: EVT_HALT, info: 24'h000002};
    halt = 1'b1;
    @(negedge clk);
    evt_drive = '0;
    quiet_events();
    rd_expect(HALT_CAUSE, {8'h0, 8'd2, 3'h0, 5'd23, 4'h0, 4'b0101},
              "HALT_CAUSE after a two-rail error");
    rd_expect(HALT_INFO, 32'h00BEEF, "HALT_INFO");
    rd_expect(STATUS, 32'h0001_3007, "STATUS while halted");
    halt_req = 1'b1;
    idle(1);
    halt_req = 1'b0;
    rd_expect(HALT_CAUSE, {8'h0, 8'd2, 3'h0, 5'd23, 4'h0, 4'b0111},
              "HALT_CAUSE with a membership request");
    rd(HALT_CAUSE, got);
    expect_eq("HALT_CAUSE against the model", got[23:2], {
              model_fatal_source, 3'h0, model_fatal_code, 5'h0, model_fatal});
    expect_eq("model fatal code", model_fatal_code, 5'd23);
    expect_eq("model fatal source", model_fatal_source, 8'd2);
    expect_eq("model fatal info", model_fatal_info, 24'h00BEEF);

    $display("[%0d] configuration parity", cycle);
    expect_eq("check.fatal before injection", check.fatal, 1'b0);
    events_before = parity_events;
    expect_eq("parity events before injection", parity_events, 0);
    wr(TEST, 32'h1);
    rd_expect(TEST, 32'h1, "TEST armed");
    wr(NODE_ID, 32'h77);
    rd_expect(TEST, 32'h0, "TEST cleared by the write");
    idle(3);
    expect_eq("check.fatal after injection", check.fatal, 1'b1);
    rd(HALT_CAUSE, got);
    expect_eq("HALT_CAUSE.CFG_PARITY", got[3], 1'b1);
    idle(4);
    expect_eq("parity events", parity_events, events_before + 1);
    expect_eq("parity event info", parity_event_info, 24'h2);
    wr(NODE_ID, 32'h77);
    idle(2);
    expect_eq("check.fatal after the rewrite", check.fatal, 1'b0);
    rd(HALT_CAUSE, got);
    expect_eq("HALT_CAUSE.CFG_PARITY sticky", got[3], 1'b1);

    $display("[%0d] slice-visible registers", cycle);
    local_access(1'b0, 12'h000, 64'h0, 8'h0, rdata, err);
    expect_eq("HUB_ID", rdata, {13'h0, live_q, 8'h0, 8'h77, 32'h5154_0100});
    expect_eq("HUB_ID error", err, 1'b0);
    local_access(1'b1, 12'h000, 64'h1, 8'hFF, rdata, err);
    expect_eq("HUB_ID write error", err, 1'b1);
    local_access(1'b0, 12'h008, 64'h0, 8'h0, rdata, err);
    expect_eq("SCRATCH reset", rdata, 64'h0);
    local_access(1'b1, 12'h008, 64'h0123_4567_89AB_CDEF, 8'hFF, rdata, err);
    expect_eq("SCRATCH write error", err, 1'b0);
    local_access(1'b1, 12'h00C, 64'hFFFF_FFFF_FFFF_FFFF, 8'hF0, rdata, err);
    local_access(1'b1, 12'h009, 64'h0000_0000_0000_5500, 8'h02, rdata, err);
    local_access(1'b0, 12'h00A, 64'h0, 8'h0, rdata, err);
    expect_eq("SCRATCH after strobed writes", rdata, 64'hFFFF_FFFF_89AB_55EF);
    foreach (reserved[i]) begin
      logic [11:0] addr;
      addr = reserved[i];
      local_access(1'b1, addr, 64'hFFFF, 8'hFF, rdata, err);
      expect_eq($sformatf("reserved 0x%0h write error", addr), err, 1'b0);
      local_access(1'b0, addr, 64'h0, 8'h0, rdata, err);
      expect_eq($sformatf("reserved 0x%0h reads zero", addr), rdata, 64'h0);
      expect_eq($sformatf("reserved 0x%0h read error", addr), err, 1'b0);
    end
    for (int i = 0; i < 10; i++) begin
      logic [11:0] addr;
      addr = 12'h200 + 12'($urandom_range(0, 'hDFF));
      if (i == 0) addr = 12'h028;
      if (i == 1) addr = 12'h0F8;
      local_access(1'b0, addr, 64'h0, 8'h0, rdata, err);
      expect_eq($sformatf("unmapped 0x%0h read error", addr), err, 1'b1);
    end
    local_access(1'b0, 12'h008, 64'h0, 8'h0, rdata, err);
    expect_eq("SCRATCH unchanged by reserved writes", rdata, 64'hFFFF_FFFF_89AB_55EF);

    $display("[%0d] APB while halted", cycle);
    wr(SKEW_LIMIT, 32'h2222);
    rd_expect(SKEW_LIMIT, 32'h2222, "SKEW_LIMIT while halted");
  endtask

  // Configuration parity after reset: one logged report whose information word is the register mask
  task automatic cfg_parity_case(input string name, input bit [15:0] offset, input bit [31:0] value,
                                 input int mask_bit);
    logic [31:0] got;
    int events_before;
    int waited;
    $display("[%0d] configuration parity in %s", cycle, name);
    @(negedge clk);
    rst_n = 1'b0;
    halt = 1'b0;
    idle(3);
    rst_n = 1'b1;
    events_before = parity_events;

    // Inject with the hub disabled, then halt as the self-check does
    wr(TEST, 32'h1);
    wr(offset, value);
    waited = 0;
    while (!check.fatal && waited < 10) begin
      idle(1);
      waited++;
    end
    expect_eq({name, ": check.fatal"}, check.fatal, 1'b1);
    idle(2);
    halt = 1'b1;
    idle(20);

    // Read the halt cause, the first error and the counters
    rd_expect(HALT_CAUSE, {8'h0, 8'(NumEvents), 3'h0, 5'd22, 4'h0, 4'b1101}, {name, ": HALT_CAUSE"});
    rd_expect(HALT_INFO, 32'h1 << mask_bit, {name, ": HALT_INFO"});
    rd_expect(FIRST_ERR, {1'b1, 1'b0, 14'h0, 8'(NumEvents), 3'h0, 5'd22}, {name, ": FIRST_ERR"});
    rd_expect(FIRST_ERR_INFO, 32'h1 << mask_bit, {name, ": FIRST_ERR_INFO"});
    for (int code = 1; code < NumCodes; code++) begin
      rd_expect(EVT_COUNTS + 16'(4 * code), (code == 22) ? 32'd1 : 32'd0,
                $sformatf("%s: counter %0d", name, code));
    end
    expect_eq({name, ": parity events"}, parity_events, events_before + 1);
    expect_eq({name, ": parity event info"}, parity_event_info, 24'h1 << mask_bit);
  endtask

  task automatic test_cfg_parity_log();
    cfg_parity_case("SKEW_LIMIT", SKEW_LIMIT, 32'd999, 3);
    cfg_parity_case("RETRY_LIMITS", RETRY_LIMITS, 32'h202, 8);
  endtask

  // Ring and rendezvous placement, port commands
  task automatic test_ring_regs();
    logic [31:0] got;
    logic [31:0] size;
    int ups_before[2];
    $display("[%0d] ring size accepts powers of two from 2 to 32768", cycle);
    wr(CTRL, 32'h0);
    size = RingSizeReset;
    for (int i = 0; i < 40; i++) begin
      logic [31:0] value;
      bit valid;
      case (i)
        0: value = 32'h0;
        1: value = 32'h1;
        2: value = 32'h2;
        3: value = 32'h3;
        4: value = 32'h8000;
        5: value = 32'h10000;
        6: value = 32'h8001;
        7: value = 32'h0001_0010;
        default: value = ($urandom_range(0, 1) == 0) ? 32'(1) << $urandom_range(0, 17) : $urandom;
      endcase
      valid = $onehot(value[15:0]) && value[15:0] >= 2;
      wr(RING_SIZE, value);
      if (valid) size = 32'(value[15:0]);
      rd_expect(RING_SIZE, size, $sformatf("RING_SIZE after writing 0x%0h", value));
      idle(1);
      expect_eq("ring mask", rdv_regs.ring_mask, 16'(size - 1));
    end

    $display("[%0d] ring and block addresses", cycle);
    wr(RING_BASE_LO, 32'h1234_567F);
    wr(RING_BASE_HI, 32'hFFFF_FFA5);
    wr(RDV_BASE_LO, 32'h89AB_CDEF);
    wr(RDV_BASE_HI, 32'h0000_013C);
    wr(RING_SIZE, 32'h100);
    rd_expect(RING_BASE_LO, 32'h1234_5670, "RING_BASE_LO keeps 16-byte alignment");
    rd_expect(RING_BASE_HI, 32'hA5, "RING_BASE_HI");
    rd_expect(RDV_BASE_LO, 32'h89AB_CD80, "RDV_BASE_LO keeps 128-byte alignment");
    rd_expect(RDV_BASE_HI, 32'h3C, "RDV_BASE_HI");
    idle(1);
    expect_eq("ring base", rdv_regs.ring_base, 40'hA5_1234_5670);
    expect_eq("block base", rdv_regs.block_base, 40'h3C_89AB_CD80);
    expect_eq("ring mask", rdv_regs.ring_mask, 16'hFF);

    $display("[%0d] ring placement is fixed while enabled", cycle);
    wr(CTRL, 32'h1);
    wr(RING_BASE_LO, 32'h0);
    wr(RING_BASE_HI, 32'h0);
    wr(RDV_BASE_LO, 32'h0);
    wr(RDV_BASE_HI, 32'h0);
    wr(RING_SIZE, 32'h4);
    rd_expect(RING_BASE_LO, 32'h1234_5670, "RING_BASE_LO while enabled");
    rd_expect(RING_BASE_HI, 32'hA5, "RING_BASE_HI while enabled");
    rd_expect(RDV_BASE_LO, 32'h89AB_CD80, "RDV_BASE_LO while enabled");
    rd_expect(RDV_BASE_HI, 32'h3C, "RDV_BASE_HI while enabled");
    rd_expect(RING_SIZE, 32'h100, "RING_SIZE while enabled");
    wr(CTRL, 32'h0);
    expect_eq("check.fatal after ring writes", check.fatal, 1'b0);

    $display("[%0d] ring size parity", cycle);
    wr(TEST, 32'h1);
    wr(RING_SIZE, 32'h200);
    idle(3);
    expect_eq("check.fatal after injection into RING_SIZE", check.fatal, 1'b1);
    expect_eq("parity event info", parity_event_info, 24'h1 << 13);
    wr(RING_SIZE, 32'h200);
    idle(2);
    expect_eq("check.fatal after rewriting RING_SIZE", check.fatal, 1'b0);

    $display("[%0d] port commands", cycle);
    foreach (ups_before[f]) ups_before[f] = port_ups[f];
    for (int i = 0; i < 4; i++) begin
      port_down = 2'(i);
      idle(1);
      rd_expect(PORT_CMD, 32'(i), "PORT_CMD down bits");
    end
    wr(PORT_CMD, 32'h0000_0100);
    idle(2);
    expect_eq("port 0 returns", port_ups[0], ups_before[0] + 1);
    expect_eq("port 1 untouched", port_ups[1], ups_before[1]);
    wr(PORT_CMD, 32'h0000_0303);
    idle(2);
    expect_eq("port 0 returns again", port_ups[0], ups_before[0] + 2);
    expect_eq("port 1 returns", port_ups[1], ups_before[1] + 1);
    wr(PORT_CMD, 32'h0000_0300, 4'b1101);
    idle(2);
    expect_eq("no return without the lane strobe", port_ups[0] + port_ups[1],
              ups_before[0] + ups_before[1] + 3);
    wr(PORT_CMD, 32'h0000_0000);
    idle(2);
    expect_eq("writing zero returns nothing", port_ups[0] + port_ups[1],
              ups_before[0] + ups_before[1] + 3);
    rd_expect(PORT_CMD, 32'h3, "PORT_CMD reads the down state only");
    port_down = 2'b00;
  endtask

  // Consumer and producer indices, rendezvous words
  task automatic test_local_ring();
    logic [63:0] rdata;
    logic err;
    int writes_before;
    $display("[%0d] ring consumer and producer", cycle);
    for (int i = 0; i < 200; i++) begin
      logic [15:0] value;
      logic [7:0] strb;
      logic [15:0] merged;
      logic [63:0] data;
      bit beyond;
      producer = (i < 20) ? 16'(i * 3) : 16'($urandom);
      consumer = producer - 16'($urandom_range(0, 40));
      if (i % 7 == 0) consumer = producer;
      if (i % 11 == 0) consumer = producer + 16'h8000;
      case ($urandom_range(0, 3))
        0: value = consumer;
        1: value = producer;
        2: value = consumer + 16'($urandom_range(0, 60));
        default: value = 16'($urandom);
      endcase
      strb = (i % 3 == 0) ? 8'($urandom) : 8'hFF;
      merged[7:0] = strb[0] ? value[7:0] : consumer[7:0];
      merged[15:8] = strb[1] ? value[15:8] : consumer[15:8];
      beyond = 16'(merged - consumer) > 16'(producer - consumer);
      data = {48'($urandom), value};
      writes_before = consumer_writes;
      local_access(1'b1, 12'h018, data, strb, rdata, err);
      expect_eq($sformatf("RING_CONSUMER write %0h over %0h, producer %0h error", merged, consumer,
                          producer), err, beyond);
      expect_eq("consumer writes passed on", consumer_writes, writes_before + (beyond ? 0 : 1));
      if (!beyond) expect_eq("consumer value passed on", last_consumer_wdata, merged);
      idle(1);
      local_access(1'b0, 12'h018 + 12'($urandom_range(0, 7)), 64'h0, 8'h0, rdata, err);
      expect_eq("RING_CONSUMER read", rdata, 64'(consumer));
      expect_eq("RING_CONSUMER read error", err, 1'b0);
      local_access(1'b0, 12'h020, 64'h0, 8'h0, rdata, err);
      expect_eq("RING_PRODUCER read", rdata, 64'(producer));
      expect_eq("RING_PRODUCER read error", err, 1'b0);
    end
    writes_before = consumer_writes;
    local_access(1'b1, 12'h020, 64'h1, 8'hFF, rdata, err);
    expect_eq("RING_PRODUCER write error", err, 1'b1);
    expect_eq("RING_PRODUCER write passes nothing on", consumer_writes, writes_before);

    $display("[%0d] rendezvous words carry each slice's copy", cycle);
    slice_copies = 1'b1;
    for (int i = 0; i < 40; i++) begin
      logic [11:0] addr;
      logic [7:0] strb;
      int unsigned word;
      word = $urandom_range(0, 3);
      addr = 12'h100 + 12'(8 * word);
      strb = 8'($urandom);
      foreach (own_copies[slice]) own_copies[slice] = {$urandom, $urandom};
      writes_before = proposal_writes;
      local_access(1'b1, addr, 64'h0, strb, rdata, err);
      expect_eq("rendezvous write error", err, 1'b0);
      expect_eq("rendezvous write passed on", proposal_writes, writes_before + 1);
      expect_eq("rendezvous word", last_proposal_word, 2'(word));
      expect_eq("rendezvous strobes", last_proposal_strb, strb);
      foreach (own_copies[slice])
        expect_eq($sformatf("slice %0d copy", slice), last_proposal_wdata[slice], own_copies[slice]);
      local_access(1'b0, addr, 64'h0, 8'h0, rdata, err);
      expect_eq("rendezvous read", rdata, 64'h0);
      expect_eq("rendezvous read error", err, 1'b0);
    end

    $display("[%0d] rendezvous writes wait while a round is open", cycle);
    round_busy = 1'b1;
    writes_before = proposal_writes;
    fork
      local_access(1'b1, 12'h118, 64'h0, 8'hFF, rdata, err);
      begin
        idle(30);
        expect_eq("rendezvous write held", proposal_writes, writes_before);
        expect_eq("request still waiting", local_regs.req_ready, 1'b0);
        round_busy = 1'b0;
      end
    join
    expect_eq("held write taken after the round", proposal_writes, writes_before + 1);
    expect_eq("held write word", last_proposal_word, 2'd3);
    round_busy = 1'b1;
    local_access(1'b0, 12'h110, 64'h0, 8'h0, rdata, err);
    expect_eq("rendezvous read while a round is open", err, 1'b0);
    local_access(1'b1, 12'h008, 64'h55, 8'h01, rdata, err);
    expect_eq("other writes pass while a round is open", err, 1'b0);
    local_access(1'b1, 12'h120, 64'h55, 8'hFF, rdata, err);
    expect_eq("reserved rendezvous offsets pass while a round is open", proposal_writes,
              writes_before + 1);
    round_busy = 1'b0;
    slice_copies = 1'b0;
    local_access(1'b1, 12'h008, 64'h0, 8'hFF, rdata, err);
  endtask

  // Reset in mid-traffic, then access in the first cycle after it
  task automatic test_reset_mid_traffic();
    logic [63:0] rdata;
    logic err;
    logic [31:0] got;
    $display("[%0d] reset in mid-traffic", cycle);
    fork
      random_events(60, 50);
      begin
        wr(SKEW_LIMIT, 32'h3333);
        wr(DEST_CMD, 32'h1FF);
        wr(ACC_CMD, 32'h2);
        wr(SLICE_CTL, 32'h0404_0404);
      end
      begin
        idle(20 + $urandom_range(0, 10));
        rst_n = 1'b0;
        psel = 1'b0;
        penable = 1'b0;
        local_req_valid = 1'b0;
        live_q = '0;
        joining_q = '0;
        probation_q = '0;
        halt = 1'b0;
      end
    join_any
    wait (!rst_n);
    idle(4);
    disable fork;
    evt_drive = '0;
    psel = 1'b0;
    penable = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;

    // APB setup phase in the first cycle after reset
    apb(1'b0, SKEW_LIMIT, 32'h0, 4'h0, got, err);
    expect_eq("SKEW_LIMIT in the first access after reset", got, 32'h6DDD0);
    expect_eq("pslverr in the first access after reset", err, 1'b0);
    test_reset_values();
    check_first_error("after reset");

    // Slice-visible request in the first cycle after a reset waits for ready
    @(negedge clk);
    rst_n = 1'b0;
    idle(3);
    rst_n = 1'b1;
    local_access(1'b0, 12'h008, 64'h0, 8'h0, rdata, err);
    expect_eq("SCRATCH after reset", rdata, 64'h0);
    expect_eq("SCRATCH error after reset", err, 1'b0);
    test_reset_values();
  endtask

  // Drop the reset just after the edge that raises pready on a write. The manager samples pready
  // at the first edge with rst_n low, where the ready register still holds it.
  task automatic reset_in_access();
    $display("[%0d] reset in the cycle that ends an APB write", cycle);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = SKEW_LIMIT;
    pwdata = 32'h3333;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    if (pready !== 1'b0) fail("pready in the first access cycle");
    rst_n <= 1'b0;
    @(posedge clk);
    if (dut.apb_i.ready_q !== 1'b1) fail("ready register not set in the second access cycle");
    if (pready !== 1'b0 || pslverr !== 1'b0)
      fail($sformatf("pready %b pslverr %b in the first reset cycle", pready, pslverr));
    else $display("[%0d] pready low in the first reset cycle", cycle);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    idle(3);
    rst_n = 1'b1;
    test_reset_values();
  endtask

  // Force-clear of a live slice with the fence check broken
  task automatic inject_force_clear();
    int clears_before;
    $display("[%0d] fault injection, force-clear of a live slice", cycle);
    live_q = 3'b011;
    joining_q = 3'b000;
    idle(2);
    clears_before = force_clears[0];
    fault_expected = 1'b1;
    force dut.cmd_i.slice_fenced = 3'b111;
    wr(SLICE_CTL, 32'h0000_0002);
    idle(3);
    release dut.cmd_i.slice_fenced;
    fault_expected = 1'b0;
    expect_eq("force-clear of live slice 0", force_clears[0], clears_before + 1);
  endtask

  // Fail on a flagged code while no fault is injected
  always @(posedge clk) begin
    if (rst_n && !access_bad_parity && access_bad_slice == '0 && !access_drop_valid_b) begin
      foreach (local_rails[i]) begin
        if (local_rails[i] == 2'b00 || local_rails[i] == 2'b11) fail("access check flagged a good code");
      end
    end
    if (rst_n && !event_flip && (voter_evt_rail == 2'b00 || voter_evt_rail == 2'b11)) begin
      fail("event check flagged two equal copies");
    end
  end

  // Offer a SCRATCH write with a bad parity, a bad slice parity and a low
  // second valid in turn, and check that it is held with a non-code word on
  // a check's pair in every cycle and applied only once the code is good
  task automatic inject_access_code();
    logic [63:0] rdata;
    logic err;
    $display("[%0d] fault injection, register access with a bad code", cycle);
    for (int kind = 0; kind < 3; kind++) begin
      @(negedge clk);
      access_bad_parity = (kind == 0);
      access_bad_slice = (kind == 1) ? 3'b010 : 3'b000;
      access_drop_valid_b = (kind == 2);
      local_req_valid = 1'b1;
      local_req_write = 1'b1;
      local_req_addr = 12'h008;
      local_req_wdata = 64'(kind + 1) * 64'h1111_0000_0101;
      local_req_strb = 8'hFF;
      repeat (8) begin
        @(negedge clk);
        if (local_regs.req_ready) fail($sformatf("access with bad code %0d taken", kind));
        if (local_regs.rsp_valid) fail($sformatf("access with bad code %0d answered", kind));
        if (!(local_rails[kind == 1 ? 1 : NumSlices] inside {2'b00, 2'b11})) begin
          fail($sformatf("bad code %0d not flagged on the check's pair", kind));
        end
      end
      local_req_valid = 1'b0;
      access_bad_parity = 1'b0;
      access_bad_slice = '0;
      access_drop_valid_b = 1'b0;
      local_access(1'b0, 12'h008, 64'h0, 8'h0, rdata, err);
      expect_eq($sformatf("SCRATCH after bad code %0d", kind), rdata, 64'h0);
    end
    local_access(1'b1, 12'h008, 64'h0123_4567_89AB_CDEF, 8'hFF, rdata, err);
    local_access(1'b0, 12'h008, 64'h0, 8'h0, rdata, err);
    expect_eq("SCRATCH after a good write", rdata, 64'h0123_4567_89AB_CDEF);
  endtask

  // Raise a voter event whose second copy differs, and check that it is
  // neither counted nor passed on, and that the check's pair is flagged
  task automatic inject_event_copy();
    logic [31:0] got;
    $display("[%0d] fault injection, voter event that differs from its copy", cycle);
    @(negedge clk);
    event_flip = 1'b1;
    evt_drive[0].valid = 1'b1;
    evt_drive[0].code = evt_code_e'(5'd4);
    evt_drive[0].info = 24'h00_0001;
    repeat (4) begin
      @(negedge clk);
      if (dut.evt_checked[0].valid) fail("event with a differing copy passed on");
      if (!(voter_evt_rail inside {2'b00, 2'b11})) fail("differing event not flagged");
    end
    evt_drive[0] = '0;
    @(negedge clk);
    event_flip = 1'b0;
    idle(3);
    rd(EVT_COUNTS + 16'(4 * 4), got);
    expect_eq("count of the dropped event", got, 0);

    // Check that the same event with a matching copy is counted
    @(negedge clk);
    evt_drive[0].valid = 1'b1;
    evt_drive[0].code = evt_code_e'(5'd4);
    @(negedge clk);
    evt_drive[0] = '0;
    idle(3);
    rd(EVT_COUNTS + 16'(4 * 4), got);
    expect_eq("count of the matching event", got, 1);
  endtask

  initial begin
    string fault;

    $display("tb_csr: register block test");
    idle(5);
    rst_n = 1'b1;

    // Single cases and fault injection run alone
    if ($test$plusargs("cfg_parity_log")) begin
      test_cfg_parity_log();
      idle(5);
      if (errors == 0) $display("TEST PASSED tb_csr");
      else $display("TEST FAILED tb_csr: %0d errors", errors);
      $finish;
    end
    if ($value$plusargs("fault=%s", fault)) begin
      if (fault == "force_clear_live") inject_force_clear();
      else if (fault == "access_code") inject_access_code();
      else if (fault == "event_copy") inject_event_copy();
      else fail($sformatf("unknown fault %s", fault));
      idle(5);
      if (errors == 0) $display("TEST PASSED tb_csr");
      else $display("TEST FAILED tb_csr: %0d errors", errors);
      $finish;
    end

    // The reset test runs alone
    if ($test$plusargs("reset_in_access")) begin
      reset_in_access();
      idle(5);
      if (errors == 0) $display("TEST PASSED tb_csr");
      else $display("TEST FAILED tb_csr: %0d errors", errors);
      $finish;
    end

    test_reset_values();
    test_read_write();
    test_enable_lock();
    test_slice_control();
    test_join();
    test_dest_cmd();
    test_access_table();
    test_counters();
    test_first_error();
    test_halt_and_parity();
    test_ring_regs();
    test_local_ring();
    test_reset_mid_traffic();
    idle(5);
    if (errors == 0) begin
      $display("TEST PASSED tb_csr");
    end else begin
      $display("TEST FAILED tb_csr: %0d errors", errors);
    end
    $finish;
  end

  // Fail on an unknown valid, ready, flag or halt, which the monitors would take as low
  logic [11:0] control_bits;

  assign control_bits = {
      sw_voteout.halt,
      acc_prog.rd_valid,
      node_upd.valid,
      node_upd.ready,
      local_regs.req_valid,
      local_regs.req_ready,
      local_regs.rsp_valid,
      csr_evt.valid,
      check.fatal,
      pready,
      pslverr,
      halt
  };

  always @(posedge clk) begin
    if (rst_n && $isunknown(control_bits)) begin
      fail($sformatf("unknown valid, ready, flag or halt: %b", control_bits));
    end
  end

  // Check that APB ends no transfer at an edge that samples reset
  always @(posedge clk) begin
    if (!rst_n && (pready || pslverr)) fail("pready or pslverr high while rst_n is low");
  end
endmodule
