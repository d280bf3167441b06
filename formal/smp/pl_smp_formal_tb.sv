// Self-match ladder proof properties in simulation

module pl_smp_formal_tb;

  logic       clk = 1'b0;
  logic       rst_n = 1'b0;
  logic [2:0] done;

  always #1 clk = ~clk;

  // Both proof sizes, and the full level count with wide counts
  pl_smp_formal_bench #(
      .SMP_LEVELS(2),
      .COUNT_W   (3)
  ) u_levels_2 (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[0])
  );

  pl_smp_formal_bench #(
      .SMP_LEVELS(3),
      .COUNT_W   (3)
  ) u_levels_3 (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[1])
  );

  pl_smp_formal_bench #(
      .SMP_LEVELS(8),
      .COUNT_W   (15),
      .HANDLES   (24),
      .VALUE_W   (4)
  ) u_levels_8 (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[2])
  );

  initial begin
    @(posedge clk);
    rst_n <= 1'b1;
    wait (&done);
    $display("pl_smp_formal_tb: done");
    $finish;
  end

endmodule
