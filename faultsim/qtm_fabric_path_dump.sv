// Fabric path recorder

module qtm_fabric_path_dump (
    input logic clk_i,
    input logic request,
    input logic [1:0] tvalid,
    input logic freeze
);

  int fd;
  string path;

  // Open the record named by the plusarg
  initial begin
    fd = 0;
    if ($value$plusargs("fabric_dump=%s", path)) begin
      fd = $fopen(path, "w");
      if (fd == 0) begin
        $error("cannot open the fabric path record %s", path);
      end else begin
        $fwrite(fd, "request:1 tvalid:2 freeze:1\n");
      end
    end
  end

  // Write the PIO request handshake and both tvalids, one line a cycle
  always @(posedge clk_i) begin
    if (fd != 0) begin
      $fwrite(fd, "%h %h %h\n", $sampled(request), $sampled(tvalid), $sampled(freeze));
    end
  end

  final begin
    if (fd != 0) begin
      $fclose(fd);
    end
  end

endmodule

bind qtm_top qtm_fabric_path_dump u_fabric_path_dump (
    .clk_i  (clk_i),
    .request(pio_req.valid && pio_req.ready),
    .tvalid ({f1_tx_tvalid, f0_tx_tvalid}),
    .freeze (freeze)
);
