// FIFO testbench

module pl_fifo_tb;

  localparam int unsigned WATCHDOG_CYCLES = 200000;

  logic clk;
  logic start;
  logic done_pow2;
  logic done_odd;
  logic done_one;
  int   passed_pow2;
  int   failed_pow2;
  int   passed_odd;
  int   failed_odd;
  int   passed_one;
  int   failed_one;
  int   passed;
  int   failed;

  pl_fifo_bench #(
      .DEPTH(4),
      .SEED (11)
  ) u_pow2 (
      .clk   (clk),
      .start (start),
      .done  (done_pow2),
      .passed(passed_pow2),
      .failed(failed_pow2)
  );

  pl_fifo_bench #(
      .DEPTH(5),
      .SEED (12)
  ) u_odd (
      .clk   (clk),
      .start (start),
      .done  (done_odd),
      .passed(passed_odd),
      .failed(failed_odd)
  );

  pl_fifo_bench #(
      .DEPTH(1),
      .SEED (13)
  ) u_one (
      .clk   (clk),
      .start (start),
      .done  (done_one),
      .passed(passed_one),
      .failed(failed_one)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Stop a hung run
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("pl_fifo: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "pl_fifo: 0 passed, 1 failed");
  end

  initial begin
    $display("pl_fifo: depths 4, 5 and 1");
    start = 1'b0;
    @(posedge clk);
    start = 1'b1;
    wait (done_pow2 && done_odd && done_one);
    passed = passed_pow2 + passed_odd + passed_one;
    failed = failed_pow2 + failed_odd + failed_one;
    $display("pl_fifo: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "pl_fifo: failures");
    $finish;
  end

endmodule
