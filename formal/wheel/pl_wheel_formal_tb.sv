// Ack-deadline wheel proof properties in simulation

module pl_wheel_formal_tb;

  logic       clk = 1'b0;
  logic       rst_n = 1'b0;
  logic [1:0] done;

  always #1 clk = ~clk;

  // The proof size, and more timers, buckets and laps
  pl_wheel_formal_bench u_small (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[0])
  );

  pl_wheel_formal_bench #(
      .TIMER_W    (4),
      .BUCKET_W   (3),
      .DUE_W      (7),
      .LAG_MAX    (4),
      .AHEAD_MAX  (24),
      .BEHIND_MAX (2),
      .STATE_BANKS(4)
  ) u_large (
      .clk  (clk),
      .rst_n(rst_n),
      .done (done[1])
  );

  initial begin
    @(posedge clk);
    rst_n <= 1'b1;
    wait (&done);
    $display("pl_wheel_formal_tb: done");
    $finish;
  end

endmodule
