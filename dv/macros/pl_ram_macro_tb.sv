// RAM wrappers on macro models

module pl_ram_macro_tb;

  localparam int unsigned DEEP_WIDTH = 100;
  localparam int unsigned DEEP_DEPTH = 300;
  localparam int unsigned SHALLOW_WIDTH = 80;
  localparam int unsigned SHALLOW_DEPTH = 60;
  localparam int unsigned PORT_WIDTH = 40;
  localparam int unsigned PORT_DEPTH = 600;
  localparam int unsigned RANDOM_CYCLES = 30000;
  localparam int unsigned SEED = 7;

  logic clk;
  logic deep_passed;
  logic deep_done;
  logic shallow_passed;
  logic shallow_done;
  logic port_passed;
  logic port_done;
  int   passed;
  int   failed;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Wrappers under random traffic, each compared with its own model
  pl_ram_macro_two_port #(
      .WIDTH (DEEP_WIDTH),
      .DEPTH (DEEP_DEPTH),
      .CYCLES(RANDOM_CYCLES),
      .NAME  ("1r1w deep")
  ) u_deep (
      .clk   (clk),
      .passed(deep_passed),
      .done  (deep_done)
  );

  pl_ram_macro_two_port #(
      .WIDTH (SHALLOW_WIDTH),
      .DEPTH (SHALLOW_DEPTH),
      .CYCLES(RANDOM_CYCLES),
      .NAME  ("1r1w shallow")
  ) u_shallow (
      .clk   (clk),
      .passed(shallow_passed),
      .done  (shallow_done)
  );

  pl_ram_macro_one_port #(
      .WIDTH (PORT_WIDTH),
      .DEPTH (PORT_DEPTH),
      .CYCLES(RANDOM_CYCLES),
      .NAME  ("1rw")
  ) u_port (
      .clk   (clk),
      .passed(port_passed),
      .done  (port_done)
  );

  initial begin
    void'($urandom(SEED));
    wait (deep_done && shallow_done && port_done);
    passed = int'(deep_passed) + int'(shallow_passed) + int'(port_passed);
    failed = 3 - passed;
    $display("pl_ram_macro: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "pl_ram_macro: failures");
    $finish;
  end

endmodule
