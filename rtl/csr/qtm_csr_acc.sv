// Access table staging and commands

module qtm_csr_acc
  import qtm_pkg::*;
  import qtm_reg_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    qtm_csr_bus_if.regs bus,
    qtm_acc_prog_if.ctl acc_prog
);

  typedef logic [ApbAddrWidth-1:0] addr_t;

  // Register access
  function automatic logic hit(input addr_t address, input int unsigned offset);
    return 32'(address) == offset;
  endfunction

  logic do_write;
  logic [ApbDataWidth-1:0] written;
  logic [ApbDataWidth-1:0] merged;

  assign do_write = bus.write;
  assign written  = bus.written;
  assign merged   = bus.merged;

  // Registers
  logic [WindowWidth-1:0] acc_index_q;
  acc_window_t window_q;
  logic acc_commit_q;
  logic acc_read_q;
  logic acc_read_pending_q;
  logic acc_inject_q;
  logic acc_parity_err_q;
  logic acc_busy;

  assign acc_busy = acc_commit_q || acc_read_q || acc_read_pending_q || acc_prog.busy;

  // Read mux
  always_comb begin
    bus.rdata = '0;
    bus.hit   = 1'b1;
    case (bus.addr)
      addr_t'(RegAccIndex): bus.rdata[AccIndexIndexLsb+:AccIndexIndexWidth] = acc_index_q;
      addr_t'(RegAccFlags): begin
        bus.rdata[AccFlagsValidLsb] = window_q.valid;
        bus.rdata[AccFlagsReadLsb] = window_q.rd;
        bus.rdata[AccFlagsWriteLsb] = window_q.wr;
        bus.rdata[AccFlagsSrcNodeLsb+:AccFlagsSrcNodeWidth] = window_q.src_node;
        bus.rdata[AccFlagsSrcMaskLsb+:AccFlagsSrcMaskWidth] = window_q.src_mask;
      end
      addr_t'(RegAccBaseLo):
      bus.rdata[AccBaseLoBaseLsb+:AccBaseLoBaseWidth] = window_q.base[AccBaseLoBaseWidth-1:0];
      addr_t'(RegAccBaseHi):
      bus.rdata[AccBaseHiBaseLsb+:AccBaseHiBaseWidth] =
          window_q.base[AccBaseLoBaseWidth+:AccBaseHiBaseWidth];
      addr_t'(RegAccSize): bus.rdata[AccSizeSizeLsb+:AccSizeSizeWidth] = window_q.size;
      addr_t'(RegAccCmd): begin
        bus.rdata[AccCmdInjectParityLsb] = acc_inject_q;
        bus.rdata[AccCmdBusyLsb] = acc_busy;
        bus.rdata[AccCmdParityErrLsb] = acc_parity_err_q;
      end
      default: bus.hit = 1'b0;
    endcase
  end

  // Access table staging
  logic acc_write;

  assign acc_write = do_write && !acc_busy;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      acc_index_q <= '0;
      window_q    <= '0;
    end else if (acc_read_pending_q && acc_prog.rd_valid) begin
      window_q <= acc_prog.rd_data;
    end else if (acc_write) begin
      if (hit(bus.addr, RegAccIndex)) begin
        acc_index_q <= merged[AccIndexIndexLsb+:AccIndexIndexWidth];
      end
      if (hit(bus.addr, RegAccFlags)) begin
        window_q.valid <= merged[AccFlagsValidLsb];
        window_q.rd <= merged[AccFlagsReadLsb];
        window_q.wr <= merged[AccFlagsWriteLsb];
        window_q.src_node <= merged[AccFlagsSrcNodeLsb+:AccFlagsSrcNodeWidth];
        window_q.src_mask <= merged[AccFlagsSrcMaskLsb+:AccFlagsSrcMaskWidth];
      end
      if (hit(bus.addr, RegAccBaseLo)) begin
        window_q.base[AccBaseLoBaseWidth-1:0] <= merged[AccBaseLoBaseLsb+:AccBaseLoBaseWidth];
      end
      if (hit(bus.addr, RegAccBaseHi)) begin
        window_q.base[AccBaseLoBaseWidth+:AccBaseHiBaseWidth] <=
            merged[AccBaseHiBaseLsb+:AccBaseHiBaseWidth];
      end
      if (hit(bus.addr, RegAccSize)) begin
        window_q.size <= merged[AccSizeSizeLsb+:AccSizeSizeWidth];
      end
    end
  end

  // Access table commands
  logic acc_cmd_write;

  assign acc_cmd_write = do_write && hit(bus.addr, RegAccCmd);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      acc_commit_q       <= 1'b0;
      acc_read_q         <= 1'b0;
      acc_read_pending_q <= 1'b0;
      acc_inject_q       <= 1'b0;
      acc_parity_err_q   <= 1'b0;
    end else begin
      acc_commit_q <= acc_cmd_write && !acc_busy && written[AccCmdCommitLsb];
      acc_read_q <= acc_cmd_write && !acc_busy && !written[AccCmdCommitLsb] &&
          written[AccCmdReadLsb];
      if (acc_read_q) begin
        acc_read_pending_q <= 1'b1;
      end else if (acc_prog.rd_valid) begin
        acc_read_pending_q <= 1'b0;
      end
      if (acc_read_pending_q && acc_prog.rd_valid) begin
        acc_parity_err_q <= acc_prog.rd_parity_err;
      end
      if (acc_commit_q) begin
        acc_inject_q <= 1'b0;
      end else if (acc_cmd_write) begin
        acc_inject_q <= merged[AccCmdInjectParityLsb];
      end
    end
  end

  assign acc_prog.commit = acc_commit_q;
  assign acc_prog.index = acc_index_q;
  assign acc_prog.staged = window_q;
  assign acc_prog.rd_req = acc_read_q;
  assign acc_prog.inject_parity = acc_inject_q;

endmodule
