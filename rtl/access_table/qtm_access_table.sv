// Access table

module qtm_access_table
  import qtm_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    qtm_acc_prog_if.tbl prog,
    qtm_acc_lookup_if.tbl lookup,
    qtm_evt_if.src evt,
    qtm_check_if.src check
);

  // Storage geometry: two banks by window bit 8, each a 64-bit and a 32-bit macro
  localparam int unsigned TableBanks = 2;
  localparam int unsigned BankDepth = NumWindows / TableBanks;
  localparam int unsigned BankAddrWidth = $clog2(BankDepth);
  localparam int unsigned EntryWidth = $bits(acc_window_t);
  localparam int unsigned LowWidth = 64;
  localparam int unsigned HighWidth = 32;
  localparam int unsigned LowDataWidth = LowWidth - 1;
  localparam int unsigned HighDataWidth = EntryWidth - LowDataWidth;
  localparam int unsigned HighPadWidth = HighWidth - 1 - HighDataWidth;
  localparam int unsigned EndWidth = OffsetWidth + 1;
  localparam int unsigned BaseHighWidth = MemAddrWidth - OffsetWidth;

  typedef struct packed {
    logic [LowWidth-1:0]  low;
    logic [HighWidth-1:0] high;
  } stored_t;

  // Pack an entry with one even parity bit per macro word
  function automatic stored_t pack_entry(input acc_window_t entry, input logic flip);
    logic [EntryWidth-1:0] bits;
    stored_t result;
    bits = entry;
    result.low = {(^bits[LowDataWidth-1:0]) ^ flip, bits[LowDataWidth-1:0]};
    result.high = {
      ^bits[EntryWidth-1:LowDataWidth], {HighPadWidth{1'b0}}, bits[EntryWidth-1:LowDataWidth]
    };
    return result;
  endfunction

  function automatic acc_window_t unpack_entry(input stored_t word);
    return acc_window_t'({word.high[HighDataWidth-1:0], word.low[LowDataWidth-1:0]});
  endfunction

  // Sweep to invalid after reset
  logic sweep_done_q;
  logic [BankAddrWidth-1:0] sweep_addr_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sweep_done_q <= 1'b0;
      sweep_addr_q <= '0;
    end else if (!sweep_done_q) begin
      sweep_addr_q <= sweep_addr_q + 1'b1;
      if (sweep_addr_q == BankAddrWidth'(BankDepth - 1)) begin
        sweep_done_q <= 1'b1;
      end
    end
  end

  // Stage commits and read-backs
  logic commit_pending_q;
  logic [WindowWidth-1:0] commit_index_q;
  acc_window_t commit_entry_q;
  logic commit_flip_q;
  logic inject_armed_q;
  logic read_pending_q;
  logic [WindowWidth-1:0] read_index_q;
  logic commit_fire;
  logic read_fire;

  assign commit_fire = sweep_done_q && commit_pending_q;
  assign read_fire   = sweep_done_q && !commit_pending_q && read_pending_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      commit_pending_q <= 1'b0;
      commit_flip_q <= 1'b0;
      inject_armed_q <= 1'b0;
      read_pending_q <= 1'b0;
    end else begin
      if (prog.commit) begin
        commit_pending_q <= 1'b1;
        commit_flip_q <= inject_armed_q || prog.inject_parity;
        inject_armed_q <= 1'b0;
      end else begin
        if (commit_fire) begin
          commit_pending_q <= 1'b0;
        end
        if (prog.inject_parity) begin
          inject_armed_q <= 1'b1;
        end
      end
      if (prog.rd_req) begin
        read_pending_q <= 1'b1;
      end else if (read_fire) begin
        read_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (prog.commit) begin
      commit_index_q <= prog.index;
      commit_entry_q <= prog.staged;
    end
    if (prog.rd_req) begin
      read_index_q <= prog.index;
    end
  end

  assign prog.busy = commit_pending_q;

  // Give the port to sweep, commit, read-back, then lookup
  logic lookup_fire;
  stored_t write_word;
  logic [BankAddrWidth-1:0] port_addr;
  logic [TableBanks-1:0] bank_req;
  logic port_we;
  stored_t bank_rdata[TableBanks];

  assign lookup.ready = sweep_done_q && !commit_pending_q && !read_pending_q;
  assign lookup_fire  = lookup.req_valid && lookup.ready;

  always_comb begin
    write_word = '0;
    port_addr = lookup.window[BankAddrWidth-1:0];
    port_we = 1'b0;
    bank_req = '0;
    if (!sweep_done_q) begin
      port_addr = sweep_addr_q;
      port_we   = 1'b1;
      bank_req  = '1;
    end else if (commit_pending_q) begin
      write_word = pack_entry(commit_entry_q, commit_flip_q);
      port_addr = commit_index_q[BankAddrWidth-1:0];
      port_we = 1'b1;
      bank_req[commit_index_q[WindowWidth-1]] = 1'b1;
    end else if (read_pending_q) begin
      port_addr = read_index_q[BankAddrWidth-1:0];
      bank_req[read_index_q[WindowWidth-1]] = 1'b1;
    end else if (lookup_fire) begin
      bank_req[lookup.window[WindowWidth-1]] = 1'b1;
    end
  end

  for (genvar b = 0; b < TableBanks; b++) begin : g_bank
    qtm_ram_1p #(
        .Width(LowWidth),
        .Depth(BankDepth)
    ) u_low (
        .clk_i  (clk_i),
        .req_i  (bank_req[b]),
        .we_i   (port_we),
        .addr_i (port_addr),
        .wdata_i(write_word.low),
        .rdata_o(bank_rdata[b].low)
    );

    qtm_ram_1p #(
        .Width(HighWidth),
        .Depth(BankDepth)
    ) u_high (
        .clk_i  (clk_i),
        .req_i  (bank_req[b]),
        .we_i   (port_we),
        .addr_i (port_addr),
        .wdata_i(write_word.high),
        .rdata_o(bank_rdata[b].high)
    );
  end

  // Lookup stage 1: read the entry
  logic l1_valid_q;
  logic [WindowWidth-1:0] l1_window_q;
  logic [OffsetWidth-1:0] l1_offset_q;
  logic [LenWidth-1:0] l1_len_q;
  logic [NodeWidth-1:0] l1_src_q;
  logic l1_need_write_q;
  logic l1_check_range_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      l1_valid_q <= 1'b0;
    end else begin
      l1_valid_q <= lookup_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_fire) begin
      l1_window_q <= lookup.window;
      l1_offset_q <= lookup.offset;
      l1_len_q <= lookup.len;
      l1_src_q <= lookup.src;
      l1_need_write_q <= lookup.need_write;
      l1_check_range_q <= lookup.check_range;
    end
  end

  // Check parity, rights and source, and start both adds
  stored_t l1_word;
  acc_window_t l1_entry;
  logic l1_parity_err;
  logic l1_right;
  logic l1_src_ok;
  logic [EndWidth-1:0] l1_end;
  logic [OffsetWidth:0] l1_addr_low;

  assign l1_word = bank_rdata[l1_window_q[WindowWidth-1]];
  assign l1_entry = unpack_entry(l1_word);
  assign l1_parity_err = (^l1_word.low) || (^l1_word.high);
  assign l1_right = l1_need_write_q ? l1_entry.wr : l1_entry.rd;
  assign l1_src_ok = ((l1_src_q ^ l1_entry.src_node) & l1_entry.src_mask) == '0;
  assign l1_end = EndWidth'(l1_offset_q) + EndWidth'(l1_len_q);
  assign l1_addr_low = {1'b0, l1_entry.base[OffsetWidth-1:0]} + {1'b0, l1_offset_q};

  // Lookup stage 2: bound compare and the upper address
  logic l2_valid_q;
  logic l2_parity_err_q;
  logic l2_granted_q;
  logic l2_check_range_q;
  logic [EndWidth-1:0] l2_end_q;
  logic [EndWidth-1:0] l2_size_q;
  logic [OffsetWidth:0] l2_addr_low_q;
  logic [BaseHighWidth-1:0] l2_base_high_q;
  logic [WindowWidth-1:0] l2_window_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      l2_valid_q <= 1'b0;
    end else begin
      l2_valid_q <= l1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (l1_valid_q) begin
      l2_parity_err_q <= l1_parity_err;
      l2_granted_q <= l1_entry.valid && l1_right && l1_src_ok;
      l2_check_range_q <= l1_check_range_q;
      l2_end_q <= l1_end;
      l2_size_q <= l1_entry.size;
      l2_addr_low_q <= l1_addr_low;
      l2_base_high_q <= l1_entry.base[MemAddrWidth-1:OffsetWidth];
      l2_window_q <= l1_window_q;
    end
  end

  // Register the result
  logic rsp_valid_q;
  logic rsp_allowed_q;
  logic rsp_parity_err_q;
  logic [WindowWidth-1:0] rsp_window_q;
  logic [MemAddrWidth-1:0] rsp_addr_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= l2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (l2_valid_q) begin
      rsp_parity_err_q <= l2_parity_err_q;
      rsp_allowed_q <= !l2_parity_err_q && l2_granted_q &&
          (!l2_check_range_q || (l2_end_q <= l2_size_q));
      rsp_window_q <= l2_window_q;
      rsp_addr_q <= {
        l2_base_high_q + BaseHighWidth'(l2_addr_low_q[OffsetWidth]), l2_addr_low_q[OffsetWidth-1:0]
      };
    end
  end

  assign lookup.rsp_valid = rsp_valid_q;
  assign lookup.rsp_allowed = rsp_valid_q && rsp_allowed_q;
  assign lookup.rsp_parity_err = rsp_valid_q && rsp_parity_err_q;
  assign lookup.rsp_window = rsp_window_q;
  assign lookup.rsp_addr = rsp_addr_q;

  // Return read-back data
  logic read_stage_q;
  logic [WindowWidth-1:0] read_stage_index_q;
  logic rd_valid_q;
  acc_window_t rd_data_q;
  logic rd_parity_err_q;
  logic [WindowWidth-1:0] rd_window_q;
  stored_t read_word;

  assign read_word = bank_rdata[read_stage_index_q[WindowWidth-1]];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_stage_q <= 1'b0;
      rd_valid_q <= 1'b0;
      rd_parity_err_q <= 1'b0;
    end else begin
      read_stage_q <= read_fire;
      rd_valid_q   <= read_stage_q;
      if (read_stage_q) begin
        rd_parity_err_q <= (^read_word.low) || (^read_word.high);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_fire) begin
      read_stage_index_q <= read_index_q;
    end
    if (read_stage_q) begin
      rd_data_q   <= unpack_entry(read_word);
      rd_window_q <= read_stage_index_q;
    end
  end

  assign prog.rd_valid = rd_valid_q;
  assign prog.rd_data = rd_data_q;
  assign prog.rd_parity_err = rd_valid_q && rd_parity_err_q;

  // Log read-back parity errors; lookup errors are logged by acceptance with their packet
  evt_t evt_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      evt_q <= '0;
    end else begin
      evt_q <= '0;
      if (rd_valid_q && rd_parity_err_q) begin
        evt_q.valid <= 1'b1;
        evt_q.code  <= EVT_ACC_PARITY;
        evt_q.info  <= 24'(rd_window_q);
      end
    end
  end

  assign evt.evt = evt_q;

  // Table parity errors drop packets and are not fatal
  assign check.rails = {1'b0, 1'b1};
  assign check.fatal = 1'b0;

endmodule
