// First-word fall-through FIFO with entry parity

module qtm_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clear_i,
    input  logic                  in_valid_i,
    output logic                  in_ready_o,
    input  logic [     Width-1:0] in_data_i,
    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output logic [     Width-1:0] out_data_o,
    output logic [CountWidth-1:0] count_o,
    output logic                  parity_err_o
);

  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  logic [Width:0] mem[Depth];
  logic [PtrWidth-1:0] write_ptr_q;
  logic [PtrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_d;
  logic ready_q;
  logic push;
  logic pop;
  logic [Width:0] head;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  // Store data with even parity
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem[write_ptr_q] <= {^in_data_i, in_data_i};
    end
  end

  // Advance the pointers
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == LastPtr) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LastPtr) ? '0 : read_ptr_q + 1'b1;
      end
    end
  end

  // Track the fill level
  always_comb begin
    count_d = count_q;
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q <= '0;
      ready_q <= 1'b1;
    end else if (clear_i) begin
      count_q <= '0;
      ready_q <= 1'b1;
    end else begin
      count_q <= count_d;
      ready_q <= (count_d != FullCount);
    end
  end

  // Accept nothing while in reset or clearing
  assign in_ready_o = ready_q && rst_ni && !clear_i;

  // Present the head and check its parity
  assign head = mem[read_ptr_q];
  assign out_valid_o = (count_q != '0);
  assign out_data_o = head[Width-1:0];
  assign parity_err_o = out_valid_o && (^head);
  assign count_o = count_q;

endmodule
