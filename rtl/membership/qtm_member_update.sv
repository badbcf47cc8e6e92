// Membership next-state logic

(* keep_hierarchy = "yes" *)
module qtm_member_update
  import qtm_pkg::*;
(
    input logic [NumSlices-1:0] live_i,
    input logic allow_simplex_i,
    input logic [NumSlices-1:0] voteout_i,
    input logic halt_i,
    output logic [NumSlices-1:0] live_o,
    output logic [NumSlices-1:0] removed_o,
    output logic halt_o
);

  localparam int unsigned CountWidth = $clog2(NumSlices + 1);
  localparam logic [CountWidth-1:0] CountOne = 1;
  localparam logic [CountWidth-1:0] CountTwo = 2;

  logic [CountWidth-1:0] minimum;
  logic [CountWidth-1:0] count;
  logic stop;

  assign minimum = allow_simplex_i ? CountOne : CountTwo;

  // Apply the requests slice by slice, stopping at the first policy break
  always_comb begin
    live_o    = live_i;
    removed_o = '0;
    halt_o    = halt_i;
    stop      = 1'b0;
    count     = '0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      count = count + CountWidth'(live_i[s]);
    end
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (!stop && voteout_i[s] && live_o[s]) begin
        if (count > minimum) begin
          live_o[s]    = 1'b0;
          removed_o[s] = 1'b1;
          count        = count - CountOne;
        end else begin
          halt_o = 1'b1;
          stop   = 1'b1;
        end
      end
    end
  end

endmodule
