// SECDED decoder, two stages

module qtm_secded_dec
  import qtm_secded_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        valid_i,
    input  logic [ SecdedDataWidth-1:0] data_i,
    input  logic [SecdedCheckWidth-1:0] check_i,
    input  logic [ SecdedAddrWidth-1:0] addr_i,
    output logic                        valid_o,
    output logic [ SecdedDataWidth-1:0] data_o,
    output logic                        corrected_o,
    output logic                        uncorrectable_o
);

  localparam data_columns_t DataColumns = data_columns();

  logic [SecdedCheckWidth-1:0] expected_check;
  logic [SecdedCheckWidth-1:0] syndrome_q;
  logic [SecdedDataWidth-1:0] data_q;
  logic valid_q;
  logic [SecdedDataWidth-1:0] flip;
  logic check_hit;
  logic any_hit;
  logic syndrome_nonzero;

  // Form the syndrome
  qtm_secded_enc u_enc (
      .data_i (data_i),
      .addr_i (addr_i),
      .check_o(expected_check)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= valid_i;
    end
  end

  // Load the data stages every cycle without an enable, since every reader takes the word only
  // with valid_o
  always_ff @(posedge clk_i) begin
    syndrome_q <= expected_check ^ check_i;
    data_q <= data_i;
  end

  // Match the syndrome against every column
  for (genvar j = 0; j < SecdedDataWidth; j++) begin : g_flip
    assign flip[j] = (syndrome_q == DataColumns[j]);
  end

  assign check_hit = $onehot(syndrome_q);
  assign any_hit = (flip != '0) || check_hit;
  assign syndrome_nonzero = (syndrome_q != '0);

  // Register the corrected word
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_o <= 1'b0;
      corrected_o <= 1'b0;
      uncorrectable_o <= 1'b0;
    end else begin
      valid_o <= valid_q;
      corrected_o <= valid_q && any_hit;
      uncorrectable_o <= valid_q && syndrome_nonzero && !any_hit;
    end
  end

  always_ff @(posedge clk_i) begin
    data_o <= data_q ^ flip;
  end

endmodule
