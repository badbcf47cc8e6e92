// Hub event queue with several writers

module qtm_rdv_evq #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 8,
    parameter int unsigned Writes = 2,
    localparam int unsigned PtrWidth = $clog2(Depth),
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Writes-1:0] push_i,
    input logic [Writes-1:0][Width-1:0] data_i,
    output logic [Writes-1:0] dropped_o,
    output logic valid_o,
    output logic [CountWidth-1:0] count_o,
    input logic pop_i,
    output logic [Width-1:0] data_o,
    output logic parity_err_o
);

  logic [Width:0] mem_q[Depth];
  logic [PtrWidth-1:0] read_ptr_q;
  logic [PtrWidth-1:0] write_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic pop;
  logic [CountWidth-1:0] room;

  assign valid_o = (count_q != '0);
  assign count_o = count_q;
  assign pop = pop_i && valid_o;
  assign room = CountWidth'(Depth) - count_q;

  // Place each write behind the earlier ones of this cycle, in writer order
  logic [Writes-1:0] accept;
  logic [Writes-1:0][PtrWidth-1:0] slot;
  logic [CountWidth-1:0] pushes;

  always_comb begin
    pushes = '0;
    accept = '0;
    slot   = '0;
    for (int unsigned k = 0; k < Writes; k++) begin
      slot[k] = write_ptr_q + PtrWidth'(pushes);
      if (push_i[k] && (pushes < room)) begin
        accept[k] = 1'b1;
        pushes = pushes + 1'b1;
      end
    end
  end

  assign dropped_o = push_i & ~accept;

  logic [PtrWidth-1:0] read_ptr_d;
  logic [PtrWidth-1:0] write_ptr_d;
  logic [CountWidth-1:0] count_d;
  logic state_parity_q;

  assign read_ptr_d  = read_ptr_q + PtrWidth'(pop);
  assign write_ptr_d = write_ptr_q + PtrWidth'(pushes);
  assign count_d     = count_q + pushes - CountWidth'(pop);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_ptr_q     <= '0;
      write_ptr_q    <= '0;
      count_q        <= '0;
      state_parity_q <= 1'b0;
    end else begin
      read_ptr_q     <= read_ptr_d;
      write_ptr_q    <= write_ptr_d;
      count_q        <= count_d;
      state_parity_q <= ^{read_ptr_d, write_ptr_d, count_d};
    end
  end

  // Store with even parity
  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < Writes; k++) begin
      if (accept[k]) begin
        mem_q[slot[k]] <= {^data_i[k], data_i[k]};
      end
    end
  end

  assign data_o = mem_q[read_ptr_q][Width-1:0];

  // Check the head entry and the pointers
  assign parity_err_o = (valid_o && (^mem_q[read_ptr_q])) ||
      (state_parity_q != ^{read_ptr_q, write_ptr_q, count_q});

endmodule
