// Slice response timer

module qtm_slice_timer
  import qtm_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  clear_i,
    input  logic                  run_i,
    input  logic                  hold_i,
    input  logic                  restart_i,
    input  logic [TimerWidth-1:0] limit_i,
    output logic                  expired_o
);

  logic [TimerWidth-1:0] count_q;
  logic expired_q;

  // Count cycles without progress
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      count_q <= '0;
    end else if (!run_i || restart_i) begin
      count_q <= '0;
    end else if (!hold_i && (count_q != '1)) begin
      count_q <= count_q + 1'b1;
    end
  end

  // Compare in a stage of its own; a limit of zero turns the timer off
  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      expired_q <= 1'b0;
    end else begin
      expired_q <= run_i && (limit_i != '0) && (count_q >= limit_i);
    end
  end

  assign expired_o = expired_q;

endmodule
