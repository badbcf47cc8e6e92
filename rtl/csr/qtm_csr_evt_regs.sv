// Event counter, first-error and halt cause registers

module qtm_csr_evt_regs
  import qtm_pkg::*;
  import qtm_reg_pkg::*;
#(
    parameter int unsigned NumEvents = 8
) (
    input logic clk_i,
    input logic rst_ni,

    qtm_csr_bus_if.regs bus,

    // Event sources
    input evt_t [NumEvents-1:0] evt_i,
    input logic halt_i,
    input logic member_halt_i,
    input logic cfg_parity_err_i,

    input logic [ApbDataWidth-1:0] error_mask_i
);

  typedef logic [ApbAddrWidth-1:0] addr_t;

  // Register access
  function automatic logic hit(input addr_t address, input int unsigned offset);
    return 32'(address) == offset;
  endfunction

  logic do_write;
  logic [ApbDataWidth-1:0] written;

  assign do_write = bus.write;
  assign written  = bus.written;

  // Decode the counter array
  logic counts_hit;
  logic [$clog2(EvtCountsEntries)-1:0] counts_index;

  assign counts_hit = bus.addr >= addr_t'(RegEvtCounts) &&
      bus.addr < addr_t'(RegEvtCounts + ApbRegBytes * EvtCountsEntries) && bus.addr[1:0] == '0;
  assign counts_index = bus.addr[2+:$clog2(EvtCountsEntries)];

  // Registers
  logic [EvtIndexIndexWidth-1:0] evt_index_q;
  logic [EvtCountsEntries-1:0] count_clear;
  logic first_clear;
  logic [EvtCountsEntries-1:0][EvtCountCountWidth-1:0] counts;
  logic first_valid;
  logic first_more;
  logic [FirstErrCodeWidth-1:0] first_code;
  logic [FirstErrSourceWidth-1:0] first_source;
  logic [FirstErrInfoInfoWidth-1:0] first_info;
  logic halt_member;
  logic halt_fatal;
  logic halt_cfg_parity;
  logic [HaltCauseCodeWidth-1:0] halt_code;
  logic [HaltCauseSourceWidth-1:0] halt_source;
  logic [HaltInfoInfoWidth-1:0] halt_info;

  // Read mux
  always_comb begin
    bus.rdata = '0;
    bus.hit   = 1'b1;
    if (counts_hit) begin
      bus.rdata[EvtCountCountLsb+:EvtCountCountWidth] = counts[counts_index];
    end else begin
      case (bus.addr)
        addr_t'(RegHaltCause): begin
          bus.rdata[HaltCauseHaltedLsb] = halt_i;
          bus.rdata[HaltCauseMemberLsb] = halt_member;
          bus.rdata[HaltCauseFatalLsb] = halt_fatal;
          bus.rdata[HaltCauseCfgParityLsb] = halt_cfg_parity;
          bus.rdata[HaltCauseCodeLsb+:HaltCauseCodeWidth] = halt_code;
          bus.rdata[HaltCauseSourceLsb+:HaltCauseSourceWidth] = halt_source;
        end
        addr_t'(RegHaltInfo): bus.rdata[HaltInfoInfoLsb+:HaltInfoInfoWidth] = halt_info;
        addr_t'(RegFirstErr): begin
          bus.rdata[FirstErrCodeLsb+:FirstErrCodeWidth] = first_code;
          bus.rdata[FirstErrSourceLsb+:FirstErrSourceWidth] = first_source;
          bus.rdata[FirstErrMoreLsb] = first_more;
          bus.rdata[FirstErrValidLsb] = first_valid;
        end
        addr_t'(RegFirstErrInfo):
        bus.rdata[FirstErrInfoInfoLsb+:FirstErrInfoInfoWidth] = first_info;
        addr_t'(RegEvtIndex): bus.rdata[EvtIndexIndexLsb+:EvtIndexIndexWidth] = evt_index_q;
        addr_t'(RegEvtCount): bus.rdata[EvtCountCountLsb+:EvtCountCountWidth] = counts[evt_index_q];
        addr_t'(RegEvtClear): bus.rdata = '0;
        default: bus.hit = 1'b0;
      endcase
    end
  end

  // Event counter controls
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      evt_index_q <= '0;
    end else if (do_write && hit(bus.addr, RegEvtIndex)) begin
      evt_index_q <= bus.merged[EvtIndexIndexLsb+:EvtIndexIndexWidth];
    end
  end

  always_comb begin
    count_clear = '0;
    if (do_write && counts_hit) begin
      count_clear[counts_index] = 1'b1;
    end
    if (do_write && hit(bus.addr, RegEvtCount)) begin
      count_clear[evt_index_q] = 1'b1;
    end
    if (do_write && hit(bus.addr, RegEvtClear) && written[EvtClearAllLsb]) begin
      count_clear = '1;
    end
  end

  assign first_clear = do_write && hit(bus.addr, RegFirstErr) && written[FirstErrValidLsb];

  qtm_csr_events #(
      .NumEvents(NumEvents)
  ) events_i (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .evt_i(evt_i),
      .member_halt_i(member_halt_i),
      .cfg_parity_err_i(cfg_parity_err_i),
      .count_clear_i(count_clear),
      .error_mask_i(error_mask_i),
      .first_clear_i(first_clear),
      .counts_o(counts),
      .first_valid_o(first_valid),
      .first_more_o(first_more),
      .first_code_o(first_code),
      .first_source_o(first_source),
      .first_info_o(first_info),
      .halt_member_o(halt_member),
      .halt_fatal_o(halt_fatal),
      .halt_cfg_parity_o(halt_cfg_parity),
      .halt_code_o(halt_code),
      .halt_source_o(halt_source),
      .halt_info_o(halt_info)
  );

endmodule
