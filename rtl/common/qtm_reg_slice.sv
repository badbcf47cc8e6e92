// Full-throughput register slice

module qtm_reg_slice #(
    parameter int unsigned Width = 8
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [Width-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [Width-1:0] out_data_o
);

  logic out_valid_q;
  logic [Width-1:0] out_data_q;
  logic skid_valid_q;
  logic skid_valid_d;
  logic [Width-1:0] skid_data_q;
  logic ready_q;
  logic in_fire;
  logic out_free;

  assign in_fire  = in_valid_i && in_ready_o;
  assign out_free = !out_valid_q || out_ready_i;

  // Load the output stage, from the skid stage first
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= skid_valid_q || in_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (out_free) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data_i;
    end
  end

  // Park a beat that arrives while the output stalls
  always_comb begin
    skid_valid_d = skid_valid_q;
    if (out_free) begin
      skid_valid_d = 1'b0;
    end else if (in_fire) begin
      skid_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!out_free && in_fire) begin
      skid_data_q <= in_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      skid_valid_q <= 1'b0;
      ready_q      <= 1'b1;
    end else begin
      skid_valid_q <= skid_valid_d;
      ready_q      <= !skid_valid_d;
    end
  end

  // Accept nothing while in reset
  assign in_ready_o  = ready_q && rst_ni;
  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

endmodule
