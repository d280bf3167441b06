// SECDED codec testbench

module pl_secded_tb;

  localparam int unsigned WATCHDOG_STEPS = 2_000_000;

  logic start;
  logic [3:0] done;
  int passed[4];
  int failed[4];

  pl_secded_bench #(
      .DATA_W(247),
      .SEED  (21)
  ) u_slot (
      .start (start),
      .done  (done[0]),
      .passed(passed[0]),
      .failed(failed[0])
  );

  pl_secded_bench #(
      .DATA_W(218),
      .SEED  (22)
  ) u_entry (
      .start (start),
      .done  (done[1]),
      .passed(passed[1]),
      .failed(failed[1])
  );

  pl_secded_bench #(
      .DATA_W(23),
      .SEED  (23)
  ) u_free (
      .start (start),
      .done  (done[2]),
      .passed(passed[2]),
      .failed(failed[2])
  );

  pl_secded_timing_bench #(
      .DATA_W(218),
      .SEED  (24)
  ) u_timing (
      .start (start),
      .done  (done[3]),
      .passed(passed[3]),
      .failed(failed[3])
  );

  // Stop a hung run
  initial begin
    #(WATCHDOG_STEPS);
    $display("pl_secded: watchdog expired after %0d steps", WATCHDOG_STEPS);
    $fatal(1, "pl_secded: 0 passed, 1 failed");
  end

  initial begin
    $display("pl_secded: data widths 247, 218 and 23");
    start = 1'b0;
    #1;
    start = 1'b1;
    wait (&done);
    $display("pl_secded: %0d passed, %0d failed", passed.sum(), failed.sum());
    if (failed.sum() != 0) $fatal(1, "pl_secded: failures");
    $finish;
  end

endmodule
