// First-word fall-through FIFO with entry parity

module qtm_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    parameter bit Macros = 1'b0,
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
  localparam logic [PtrWidth:0] DepthWide = (PtrWidth + 1)'(Depth);

  logic [PtrWidth-1:0] write_ptr_q;
  logic [PtrWidth-1:0] write_ptr_d;
  logic [PtrWidth-1:0] read_ptr_q;
  logic [PtrWidth-1:0] read_ptr_d;
  logic [CountWidth-1:0] count_q;
  logic [CountWidth-1:0] count_d;
  logic write_ptr_parity_q;
  logic read_ptr_parity_q;
  logic count_parity_q;
  logic [PtrWidth:0] ptr_distance;
  logic [CountWidth-1:0] count_wrapped;
  logic state_err;
  logic range_err;
  logic ready_q;
  logic push;
  logic pop;
  logic [Width:0] head;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;

  // Advance the pointers
  always_comb begin
    write_ptr_d = write_ptr_q;
    read_ptr_d  = read_ptr_q;
    if (push) begin
      write_ptr_d = (write_ptr_q == LastPtr) ? '0 : write_ptr_q + 1'b1;
    end
    if (pop) begin
      read_ptr_d = (read_ptr_q == LastPtr) ? '0 : read_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      write_ptr_q        <= '0;
      read_ptr_q         <= '0;
      write_ptr_parity_q <= 1'b0;
      read_ptr_parity_q  <= 1'b0;
    end else begin
      write_ptr_q        <= write_ptr_d;
      read_ptr_q         <= read_ptr_d;
      write_ptr_parity_q <= ^write_ptr_d;
      read_ptr_parity_q  <= ^read_ptr_d;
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

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      count_parity_q <= 1'b0;
    end else begin
      count_parity_q <= ^count_d;
    end
  end

  // Check the pointers, the count and the ready flag against their parity and
  // each other. The parity bits catch a flip that the distance cannot see,
  // such as an empty count turning into a full one.
  always_comb begin
    ptr_distance = {1'b0, write_ptr_q} - {1'b0, read_ptr_q};
    if (write_ptr_q < read_ptr_q) begin
      ptr_distance = ptr_distance + DepthWide;
    end
    count_wrapped = (count_q == FullCount) ? '0 : count_q;
  end

  assign state_err = rst_ni && ((^{write_ptr_q, write_ptr_parity_q}) ||
                                (^{read_ptr_q, read_ptr_parity_q}) ||
                                (^{count_q, count_parity_q}) ||
                                (CountWidth'(ptr_distance) != count_wrapped) ||
                                (ready_q != (count_q != FullCount)) || range_err);

  // Accept nothing while in reset or clearing
  assign in_ready_o = ready_q && rst_ni && !clear_i;

  // Store data with even parity and present the head
  if (Macros) begin : g_macro
    logic [Width:0] ram_rdata;
    logic [Width:0] bypass_q;
    logic bypass_sel_q;

    // Read the next head every cycle. A push into the entry that becomes the head in that cycle
    // is not yet in the read word, so the head then comes from the bypass register.
    qtm_ram_1r1w #(
        .Width (Width + 1),
        .Depth (Depth),
        .Macros(1'b1)
    ) u_ram (
        .clk_i  (clk_i),
        .re_i   (1'b1),
        .raddr_i(read_ptr_d),
        .rdata_o(ram_rdata),
        .we_i   (push),
        .waddr_i(write_ptr_q),
        .wdata_i({^in_data_i, in_data_i}),
        .wmask_i('1)
    );

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        bypass_sel_q <= 1'b0;
      end else begin
        bypass_sel_q <= push && (write_ptr_q == read_ptr_d);
      end
    end

    // The bypass word is read only in the cycle after a push, so it loads every cycle
    always_ff @(posedge clk_i) begin
      bypass_q <= {^in_data_i, in_data_i};
    end

    assign head = bypass_sel_q ? bypass_q : ram_rdata;

  end else begin : g_flops
    logic [Width:0] mem[Depth];

    always_ff @(posedge clk_i) begin
      if (push) begin
        mem[write_ptr_q] <= {^in_data_i, in_data_i};
      end
    end

    if (Depth == (1 << PtrWidth)) begin : g_whole_range
      assign head = mem[read_ptr_q];
    end else begin : g_part_range
      // A pointer past the last entry can only come from an upset. Select the head by
      // comparison, so that such a pointer reads a word of bad parity rather than past the end
      // of the array.
      always_comb begin
        head = {1'b1, Width'(0)};
        for (int unsigned i = 0; i < Depth; i++) begin
          if (read_ptr_q == PtrWidth'(i)) begin
            head = mem[i];
          end
        end
      end
    end
  end

  // Flag a pointer past the last entry
  if (Depth == (1 << PtrWidth)) begin : g_no_range_check
    assign range_err = 1'b0;
  end else begin : g_range_check
    assign range_err = (read_ptr_q > LastPtr) || (write_ptr_q > LastPtr);
  end

  // Check the head parity
  assign out_valid_o = (count_q != '0);
  assign out_data_o = head[Width-1:0];
  assign parity_err_o = (out_valid_o && (^head)) || state_err;
  assign count_o = count_q;

endmodule
