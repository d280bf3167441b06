// Reset synchronizer testbench

module pl_reset_sync_tb;

  localparam int unsigned PULSES = 200;
  localparam int unsigned SEED = 9;

  logic clk;
  logic rst_n_in;
  logic rst_n_out;
  int   errors;
  int   passed;
  int   failed;

  pl_reset_sync u_dut (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n_out)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  task automatic expect_out(logic value, string what);
    if (rst_n_out !== value) begin
      if (errors < 5) $display("pl_reset_sync: %s, rst_n_out=%b", what, rst_n_out);
      errors++;
    end
  endtask

  task automatic finish_case(string name);
    if (errors == 0) begin
      passed++;
      $display("pl_reset_sync %s: passed", name);
    end else begin
      failed++;
      $display("pl_reset_sync %s: FAILED, %0d errors", name, errors);
    end
    errors = 0;
  endtask

  // Release takes exactly two rising edges
  task automatic check_release();
    @(negedge clk);
    rst_n_in = 1'b1;
    expect_out(1'b0, "released before any edge");
    @(negedge clk);
    expect_out(1'b0, "released after one edge");
    @(negedge clk);
    expect_out(1'b1, "still in reset after two edges");
  endtask

  initial begin
    void'($urandom(SEED));
    errors   = 0;
    passed   = 0;
    failed   = 0;

    // Output follows an assert with no clock edge
    rst_n_in = 1'b0;
    #2;
    expect_out(1'b0, "not reset with the clock stopped");
    repeat (3) @(posedge clk);
    check_release();
    repeat (5) @(posedge clk);
    #3;
    rst_n_in = 1'b0;
    #1;
    expect_out(1'b0, "assert waited for a clock edge");
    finish_case("asynchronous assert");

    check_release();
    finish_case("two-edge release");

    // Short pulses at random points in the cycle
    for (int pulse = 0; pulse < PULSES; pulse++) begin
      repeat ($urandom_range(4, 1)) @(posedge clk);
      #($urandom_range(8, 1));
      rst_n_in = 1'b0;
      #1;
      expect_out(1'b0, "pulse missed");
      #($urandom_range(12, 1));
      check_release();
    end
    finish_case("random pulses");

    $display("pl_reset_sync: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "pl_reset_sync: failures");
    $finish;
  end

endmodule
