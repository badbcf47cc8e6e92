// Two-rail checker tree

module qtm_tworail_tree #(
    parameter int unsigned Num = 2
) (
    input  logic [Num-1:0][1:0] rails_i,
    output logic [    1:0]      z_o
);

  localparam int unsigned Levels = (Num > 1) ? $clog2(Num) : 0;

  // Halve the number of pairs at each level, passing an odd one through
  for (genvar l = 0; l <= Levels; l++) begin : g_level
    localparam int unsigned Count = (Num + (1 << l) - 1) >> l;

    logic [Count-1:0][1:0] pairs;

    if (l == 0) begin : g_inputs
      assign pairs = rails_i;
    end else begin : g_cells
      localparam int unsigned PrevCount = (Num + (1 << (l - 1)) - 1) >> (l - 1);

      for (genvar i = 0; i < Count; i++) begin : g_node
        if (2 * i + 1 < PrevCount) begin : g_cell
          qtm_tworail_cell u_cell (
              .a_i(g_level[l-1].pairs[2*i]),
              .b_i(g_level[l-1].pairs[2*i+1]),
              .z_o(pairs[i])
          );
        end else begin : g_pass
          assign pairs[i] = g_level[l-1].pairs[2*i];
        end
      end
    end
  end

  assign z_o = g_level[Levels].pairs[0];

endmodule
