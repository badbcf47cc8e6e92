// Self-check and halt

module qtm_selfcheck
  import qtm_pkg::*;
#(
    parameter int unsigned NumFatal = 1,
    parameter int unsigned NumRails = 1,
    parameter logic [NumFatal-1:0] ReportedFatal = '0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumFatal-1:0] fatal_i,
    input logic [NumRails-1:0][1:0] rails_i,
    input logic halt_req_i,
    output logic freeze_o,
    output logic halt_o,
    output logic halt_b_o,
    qtm_evt_if.src evt
);

  localparam logic [1:0] RailGood = 2'b01;
  localparam int unsigned InfoFatalBits = (NumFatal < 16) ? NumFatal : 16;

  logic [NumFatal-1:0] fatal_q;
  logic [NumRails-1:0][1:0] rails_q;
  logic halt_req_q;
  logic [1:0] rails_z;
  logic rail_error;
  logic fatal_error;
  logic unreported_fatal;
  logic error;
  logic halt_q;
  logic run_q;
  evt_t evt_q;
  evt_t evt_d;

  // Capture the error inputs
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fatal_q    <= '0;
      rails_q    <= '{default: RailGood};
      halt_req_q <= 1'b0;
    end else begin
      fatal_q    <= fatal_i;
      rails_q    <= rails_i;
      halt_req_q <= halt_req_i;
    end
  end

  // Reduce the rail pairs
  qtm_tworail_tree #(
      .Num(NumRails)
  ) u_tree (
      .rails_i(rails_q),
      .z_o    (rails_z)
  );

  assign rail_error       = (rails_z == 2'b00) || (rails_z == 2'b11);
  assign fatal_error      = |fatal_q;
  assign unreported_fatal = |(fatal_q & ~ReportedFatal);
  assign error            = rail_error || fatal_error || halt_req_q;

  // Hold the halt until reset, in two registers of opposite sense so that
  // neither one stuck at its idle value can keep the hub running
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      halt_q <= 1'b0;
      run_q  <= 1'b1;
    end else if (error) begin
      halt_q <= 1'b1;
      run_q  <= 1'b0;
    end
  end

  assign freeze_o = rst_ni && (halt_q || !run_q);
  assign halt_o   = rst_ni && (halt_q || !run_q);

  // Give the voter's second core a halt line from the second register alone
  assign halt_b_o = rst_ni && !run_q;

  // Report the first cause once. A unit marked in ReportedFatal logs its own
  // event for its flag, so a halt caused by such flags alone is not reported again.
  always_comb begin
    evt_d = '0;
    if (error && !halt_q && (rail_error || unreported_fatal || halt_req_q)) begin
      evt_d.valid = 1'b1;
      if (rail_error) begin
        evt_d.code = EVT_TWORAIL;
      end else if (unreported_fatal) begin
        evt_d.code = EVT_PARITY_FATAL;
      end else begin
        evt_d.code = EVT_HALT;
      end
      evt_d.info[0] = rail_error;
      evt_d.info[1] = fatal_error;
      evt_d.info[2] = halt_req_q;
      evt_d.info[8+:InfoFatalBits] = fatal_q[InfoFatalBits-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      evt_q <= '0;
    end else begin
      evt_q <= evt_d;
    end
  end

  assign evt.evt = rst_ni ? evt_q : '0;

endmodule
