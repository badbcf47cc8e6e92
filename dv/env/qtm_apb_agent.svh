// Service processor: APB4 manager and the register set-up

class qtm_apb_agent;
  virtual qtm_tb_apb_if vif;
  int errors;
  int timeout = 1000;

  // DEST_CMD written and not yet taken, and the fabric that learns of each reset taken. The testbench
  // top feeds the BUSY flop in dest_busy, for the exact cycle; without it a read of BUSY clear stands in.
  qtm_fabric fabric;
  bit dest_waiting;
  bit [ApbDataWidth-1:0] dest_value;
  longint dest_written;
  bit dest_busy_fed;
  bit dest_busy_last;
  int dest_resets;

  function new(virtual qtm_tb_apb_if vif);
    this.vif = vif;
  endfunction

  // A command taken at the given cycle; a reset fails the node's stream there
  function void dest_taken(bit [ApbDataWidth-1:0] value, longint at);
    dest_waiting = 0;
    if (!value[qtm_reg_pkg::DestCmdResetLsb]) return;
    dest_resets++;
    if (fabric != null) fabric.dest_reset(value[qtm_reg_pkg::DestCmdNodeLsb+:8], at);
  endfunction

  // BUSY of DEST_CMD in this cycle, and whether the hub is out of reset
  function void dest_busy(bit running, bit busy);
    dest_busy_fed = 1;
    if (!running) begin
      dest_waiting = 0;
      dest_busy_last = 0;
      return;
    end
    if (dest_busy_last && !busy && dest_waiting) dest_taken(dest_value, cycle);
    dest_busy_last = busy;
  endfunction

  // A write while BUSY is set is ignored, so only the first write of a command is kept
  function void dest_write(bit [ApbDataWidth-1:0] value);
    if (dest_waiting) return;
    dest_waiting = 1;
    dest_value = value;
    dest_written = cycle;
  endfunction

  function void check_dest_taken();
    if (!dest_waiting) return;
    $error("APB: DEST_CMD %08h written at %0d was never taken", dest_value, dest_written);
    errors++;
  endfunction

  function void idle();
    vif.psel <= 0;
    vif.penable <= 0;
    vif.pwrite <= 0;
    vif.paddr <= 0;
    vif.pwdata <= 0;
    vif.pstrb <= 0;
    vif.pprot <= 0;
  endfunction

  // One transfer; the setup phase starts on the next edge
  task automatic transfer(bit write, bit [ApbAddrWidth-1:0] addr, bit [ApbDataWidth-1:0] wdata,
                          output bit [ApbDataWidth-1:0] rdata, output bit slverr);
    int waited = 0;
    vif.psel <= 1;
    vif.penable <= 0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= wdata;
    vif.pstrb <= write ? 4'hf : 4'h0;
    vif.pprot <= 0;
    @(posedge vif.clk_i);
    vif.penable <= 1;
    do begin
      @(posedge vif.clk_i);
      waited++;
      if (waited > timeout) begin
        $error("APB: no PREADY for %04h within %0d cycles", addr, timeout);
        errors++;
        break;
      end
      if ($isunknown({vif.pready, vif.pslverr})) begin
        $error("APB: unknown pready %b or pslverr %b for %04h", vif.pready, vif.pslverr, addr);
        errors++;
        break;
      end
    end while (!vif.pready);
    rdata = vif.prdata;
    slverr = vif.pslverr;
    vif.psel <= 0;
    vif.penable <= 0;
  endtask

  task automatic write(bit [ApbAddrWidth-1:0] addr, bit [ApbDataWidth-1:0] data);
    bit [ApbDataWidth-1:0] unused;
    bit slverr;
    transfer(1, addr, data, unused, slverr);
    if (slverr) begin
      $error("APB: write of %08h to %04h answered PSLVERR", data, addr);
      errors++;
    end else if (addr == qtm_reg_pkg::RegDestCmd) begin
      dest_write(data);
    end
  endtask

  task automatic read(bit [ApbAddrWidth-1:0] addr, output bit [ApbDataWidth-1:0] data);
    bit slverr;
    transfer(0, addr, 0, data, slverr);
    if (slverr) begin
      $error("APB: read of %04h answered PSLVERR", addr);
      errors++;
    end else if (addr == qtm_reg_pkg::RegDestCmd && dest_waiting && !dest_busy_fed &&
                 !data[qtm_reg_pkg::DestCmdBusyLsb]) begin
      dest_taken(data, cycle);
    end
  endtask

  task automatic expect_read(bit [ApbAddrWidth-1:0] addr, bit [ApbDataWidth-1:0] mask,
                             bit [ApbDataWidth-1:0] want, string name);
    bit [ApbDataWidth-1:0] data;
    read(addr, data);
    if ((data & mask) != (want & mask)) begin
      $error("APB: %s reads %08h, expected %08h under mask %08h", name, data, want, mask);
      errors++;
    end
  endtask
endclass

// Register-level configuration from the testbench knobs
class qtm_configurator;
  qtm_apb_agent apb;
  qtm_env_cfg cfg;

  function new(qtm_apb_agent apb, qtm_env_cfg cfg);
    this.apb = apb;
    this.cfg = cfg;
  endfunction

  task automatic window(int unsigned index, bit [NodeWidth-1:0] source, bit [MemAddrWidth-1:0] base,
                        int unsigned size, bit read, bit write);
    bit [ApbDataWidth-1:0] flags;
    bit [ApbDataWidth-1:0] status;
    int polls = 0;
    flags = 0;
    flags[qtm_reg_pkg::AccFlagsValidLsb] = 1;
    flags[qtm_reg_pkg::AccFlagsReadLsb] = read;
    flags[qtm_reg_pkg::AccFlagsWriteLsb] = write;
    flags[qtm_reg_pkg::AccFlagsSrcNodeLsb+:8] = source;
    flags[qtm_reg_pkg::AccFlagsSrcMaskLsb+:8] = 8'hff;
    apb.write(qtm_reg_pkg::RegAccIndex, index);
    apb.write(qtm_reg_pkg::RegAccFlags, flags);
    apb.write(qtm_reg_pkg::RegAccBaseLo, base[31:0]);
    apb.write(qtm_reg_pkg::RegAccBaseHi, 32'(base[MemAddrWidth-1:32]));
    apb.write(qtm_reg_pkg::RegAccSize, size);
    apb.write(qtm_reg_pkg::RegAccCmd, 1 << qtm_reg_pkg::AccCmdCommitLsb);
    do begin
      apb.read(qtm_reg_pkg::RegAccCmd, status);
      polls++;
    end while (status[qtm_reg_pkg::AccCmdBusyLsb] && polls < 1000);
    if (status[qtm_reg_pkg::AccCmdBusyLsb]) begin
      $error("access table: window %0d commit still busy", index);
      apb.errors++;
    end
  endtask

  // Full set-up, then enable
  task automatic configure(bit enable = 1);
    bit [ApbDataWidth-1:0] value;
    apb.expect_read(qtm_reg_pkg::RegId, '1, qtm_reg_pkg::IdValue, "ID");
    apb.write(qtm_reg_pkg::RegNodeId, cfg.hub_node);
    apb.write(qtm_reg_pkg::RegIncBase, cfg.inc_base);
    apb.write(qtm_reg_pkg::RegSkewLimit, cfg.skew_limit);
    apb.write(qtm_reg_pkg::RegMemReadTimeout, cfg.mem_read_timeout);
    apb.write(qtm_reg_pkg::RegMemWriteTimeout, cfg.mem_write_timeout);
    apb.write(qtm_reg_pkg::RegPioReadTimeout, cfg.pio_read_timeout);
    apb.write(qtm_reg_pkg::RegAckTimeout, cfg.ack_timeout);
    value = 0;
    value[qtm_reg_pkg::RetryLimitsSameLsb+:4] = 4'(cfg.same_port_retries);
    value[qtm_reg_pkg::RetryLimitsOtherLsb+:4] = 4'(cfg.other_port_retries);
    apb.write(qtm_reg_pkg::RegRetryLimits, value);
    apb.write(qtm_reg_pkg::RegLinkStallLimit, cfg.link_stall_limit);
    apb.write(qtm_reg_pkg::RegLive, cfg.live_mask);
    apb.write(qtm_reg_pkg::RegProbation, cfg.probation);
    foreach (cfg.in_window[p]) window(cfg.in_window[p], cfg.peer_node[p], cfg.in_base[p], cfg.in_size, 1, 1);
    if (!enable) return;

    // Tables initialize for up to 1,024 cycles after reset
    while (cycle - reset_release < 1100) @(posedge apb.vif.clk_i);
    set_enable(1);
  endtask

  task automatic set_enable(bit on);
    bit [ApbDataWidth-1:0] value = 0;
    value[qtm_reg_pkg::CtrlEnableLsb] = on;
    value[qtm_reg_pkg::CtrlAllowSimplexLsb] = cfg.allow_simplex;
    apb.write(qtm_reg_pkg::RegCtrl, value);
  endtask

  task automatic read_status(output bit [ApbDataWidth-1:0] value);
    apb.read(qtm_reg_pkg::RegStatus, value);
  endtask

  // Slice control byte: soft reset, force-clear, vote-out
  task automatic slice_ctl(int slice, bit soft_reset, bit force_clear, bit vote_out);
    bit [ApbDataWidth-1:0] value = 0;
    value[slice*qtm_reg_pkg::SliceCtlStride+qtm_reg_pkg::SliceCtlSoftResetLsb] = soft_reset;
    value[slice*qtm_reg_pkg::SliceCtlStride+qtm_reg_pkg::SliceCtlForceClearLsb] = force_clear;
    value[slice*qtm_reg_pkg::SliceCtlStride+qtm_reg_pkg::SliceCtlVoteOutLsb] = vote_out;
    apb.write(qtm_reg_pkg::RegSliceCtl, value);
  endtask
endclass
