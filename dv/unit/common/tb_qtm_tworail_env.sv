// Code and fault checks on one two-rail tree

module tb_qtm_tworail_env #(
    parameter int unsigned Num = 2,
    parameter int unsigned NumVectors = 300
) (
    input  logic clk,
    output int   errors,
    output int   faults,
    output bit   done
);

  logic [Num-1:0][1:0] rails = '0;
  logic [1:0] z;

  qtm_tworail_tree #(
      .Num(Num)
  ) u_dut (
      .rails_i(rails),
      .z_o    (z)
  );

  function automatic logic [Num-1:0][1:0] random_code();
    logic [Num-1:0][1:0] value;
    for (int i = 0; i < Num; i++) value[i] = $urandom_range(1) ? 2'b01 : 2'b10;
    return value;
  endfunction

  initial begin
    logic [Num-1:0][1:0] good;
    logic [Num-1:0][1:0] bad;
    errors = 0;
    faults = 0;
    done = 1'b0;
    @(posedge clk);
    for (int n = 0; n < NumVectors; n++) begin
      // A valid input gives a valid output
      good  = random_code();
      rails = good;
      #1;
      if (z != 2'b01 && z != 2'b10) begin
        $error("%m: valid input %b gave %b", good, z);
        errors++;
      end

      // Every single rail flipped gives a non-code output
      for (int i = 0; i < Num; i++) begin
        for (int r = 0; r < 2; r++) begin
          bad = good;
          bad[i][r] = ~bad[i][r];
          rails = bad;
          #1;
          if (z == 2'b01 || z == 2'b10) begin
            $error("%m: rail %0d of pair %0d flipped in %b not flagged (%b)", r, i, good, z);
            errors++;
          end
          faults++;
        end
      end

      // Several bad pairs are flagged too
      bad = good;
      for (int i = 0; i < Num; i++) begin
        if ($urandom_range(2) == 0) bad[i] = $urandom_range(1) ? 2'b00 : 2'b11;
      end
      rails = bad;
      #1;
      if (bad != good && (z == 2'b01 || z == 2'b10)) begin
        $error("%m: input %b not flagged (%b)", bad, z);
        errors++;
      end
      @(posedge clk);
    end
    done = 1'b1;
  end

endmodule
