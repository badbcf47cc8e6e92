// Event counters and error capture

module qtm_csr_events
  import qtm_pkg::*;
  import qtm_reg_pkg::*;
#(
    parameter int unsigned NumEvents = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Event sources
    input evt_t [NumEvents-1:0] evt_i,
    input logic member_halt_i,
    input logic cfg_parity_err_i,

    // Register controls
    // Codes 0 and those above EVT_HALT have no counter, so their clear bits are unused.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [EvtCountsEntries-1:0] count_clear_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [EvtCountsEntries-1:0] error_mask_i,
    input logic first_clear_i,

    // Counters
    output logic [EvtCountsEntries-1:0][EvtCountCountWidth-1:0] counts_o,

    // First error
    output logic first_valid_o,
    output logic first_more_o,
    output logic [FirstErrCodeWidth-1:0] first_code_o,
    output logic [FirstErrSourceWidth-1:0] first_source_o,
    output logic [FirstErrInfoInfoWidth-1:0] first_info_o,

    // Halt cause
    output logic halt_member_o,
    output logic halt_fatal_o,
    output logic halt_cfg_parity_o,
    output logic [HaltCauseCodeWidth-1:0] halt_code_o,
    output logic [HaltCauseSourceWidth-1:0] halt_source_o,
    output logic [HaltInfoInfoWidth-1:0] halt_info_o
);

  localparam int unsigned NumCodes = int'(EVT_HALT) + 1;
  localparam int unsigned IncrementWidth = $clog2(NumEvents + 1);
  localparam int unsigned CountWidth = EvtCountCountWidth;
  localparam int unsigned CodeWidth = FirstErrCodeWidth;
  localparam int unsigned SourceWidth = FirstErrSourceWidth;
  localparam int unsigned InfoWidth = FirstErrInfoInfoWidth;
  localparam logic [CountWidth-1:0] CountMax = '1;

  if (NumEvents > 2 ** SourceWidth) begin : gen_source_check
    $error("NumEvents does not fit the source field");
  end

  typedef struct packed {
    logic found;
    logic several;
    logic [CodeWidth-1:0] code;
    logic [SourceWidth-1:0] source;
    logic [InfoWidth-1:0] info;
  } pick_t;

  // Pick the lowest source that reports a selected code
  function automatic pick_t pick_first(input evt_t [NumEvents-1:0] events,
                                       input logic [EvtCountsEntries-1:0] select);
    pick_t result;
    result = '0;
    for (int unsigned source = 0; source < NumEvents; source++) begin
      if (events[source].valid && events[source].code != EVT_NONE && select[events[source].code]) begin
        if (result.found) begin
          result.several = 1'b1;
        end else begin
          result.found  = 1'b1;
          result.code   = events[source].code;
          result.source = SourceWidth'(source);
          result.info   = events[source].info;
        end
      end
    end
    return result;
  endfunction

  // Count reports per code
  logic [NumCodes-1:1][IncrementWidth-1:0] increment_d;
  logic [NumCodes-1:1][IncrementWidth-1:0] increment_q;

  always_comb begin
    increment_d = '0;
    for (int unsigned code = 1; code < NumCodes; code++) begin
      for (int unsigned source = 0; source < NumEvents; source++) begin
        if (evt_i[source].valid && evt_i[source].code == evt_code_e'(code)) begin
          increment_d[code] = increment_d[code] + IncrementWidth'(1'b1);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      increment_q <= '0;
    end else begin
      increment_q <= increment_d;
    end
  end

  // Saturating counters
  for (genvar code = 0; code < EvtCountsEntries; code++) begin : gen_counter
    if (code == 0 || code >= NumCodes) begin : gen_unused
      assign counts_o[code] = '0;
    end else begin : gen_used
      logic [  CountWidth:0] sum;
      logic [CountWidth-1:0] count_q;

      assign sum = {1'b0, count_q} + (CountWidth + 1)'(increment_q[code]);

      always_ff @(posedge clk_i) begin
        if (!rst_ni) begin
          count_q <= '0;
        end else if (count_clear_i[code]) begin
          count_q <= CountWidth'(increment_q[code]);
        end else if (sum[CountWidth]) begin
          count_q <= CountMax;
        end else begin
          count_q <= sum[CountWidth-1:0];
        end
      end

      assign counts_o[code] = count_q;
    end
  end

  // Select errors and fatal events
  localparam logic [EvtCountsEntries-1:0] FatalCodes = (EvtCountsEntries'(1'b1) << EVT_ECC_FATAL) |
      (EvtCountsEntries'(1'b1) << EVT_PARITY_FATAL) | (EvtCountsEntries'(1'b1) << EVT_TWORAIL) |
      (EvtCountsEntries'(1'b1) << EVT_HALT);

  pick_t error_q;
  // The halt cause keeps only the first fatal event, so fatal_q.several is unused.
  /* verilator lint_off UNUSEDSIGNAL */
  pick_t fatal_q;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      error_q <= '0;
      fatal_q <= '0;
    end else begin
      error_q <= pick_first(evt_i, error_mask_i);
      fatal_q <= pick_first(evt_i, FatalCodes);
    end
  end

  // Capture the first error
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      first_valid_o  <= 1'b0;
      first_more_o   <= 1'b0;
      first_code_o   <= '0;
      first_source_o <= '0;
      first_info_o   <= '0;
    end else if (first_clear_i || !first_valid_o) begin
      first_valid_o <= error_q.found;
      first_more_o  <= error_q.several;
      if (error_q.found) begin
        first_code_o   <= error_q.code;
        first_source_o <= error_q.source;
        first_info_o   <= error_q.info;
      end
    end else if (error_q.found) begin
      first_more_o <= 1'b1;
    end
  end

  // Capture the halt cause until reset
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      halt_member_o     <= 1'b0;
      halt_cfg_parity_o <= 1'b0;
      halt_fatal_o      <= 1'b0;
      halt_code_o       <= '0;
      halt_source_o     <= '0;
      halt_info_o       <= '0;
    end else begin
      if (member_halt_i) begin
        halt_member_o <= 1'b1;
      end
      if (cfg_parity_err_i) begin
        halt_cfg_parity_o <= 1'b1;
      end
      if (!halt_fatal_o && fatal_q.found) begin
        halt_fatal_o  <= 1'b1;
        halt_code_o   <= fatal_q.code;
        halt_source_o <= fatal_q.source;
        halt_info_o   <= fatal_q.info;
      end
    end
  end

endmodule
