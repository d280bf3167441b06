// Skid buffer testbench

module pl_skid_tb;

  localparam int unsigned WIDTH = 32;
  localparam int unsigned RANDOM_CYCLES = 20000;
  localparam int unsigned STREAM_CYCLES = 2000;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned SEED = 7;

  logic             clk;
  logic             rst_n;
  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;

  logic [WIDTH-1:0] expected   [$];
  logic [WIDTH-1:0] next_value;
  logic             in_taken;
  int               sent;
  int               received;
  int               errors;
  int               passed;
  int               failed;

  pl_skid #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  // Check the producer side obeys AXI-Stream too
  pl_axis_checker #(
      .DATA_W(WIDTH)
  ) u_in_checker (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(in_valid),
      .tready(in_ready),
      .tdata (in_data),
      .tlast (1'b0)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("pl_skid: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "pl_skid: 0 passed, 1 failed");
  end

  // Sample both handshakes at the edge and keep the scoreboard
  task automatic clock_edge();
    logic in_fire;
    logic out_fire;
    in_fire  = in_valid && in_ready;
    out_fire = out_valid && out_ready;
    in_taken = in_fire;
    if (in_fire) begin
      expected.push_back(in_data);
      sent++;
    end
    if (out_fire) begin
      if (expected.size() == 0) begin
        if (errors < 5) $display("pl_skid: output %h with nothing sent", out_data);
        errors++;
      end else begin
        if (out_data !== expected[0]) begin
          if (errors < 5) $display("pl_skid: output %h, expected %h", out_data, expected[0]);
          errors++;
        end
        void'(expected.pop_front());
        received++;
      end
    end
    @(posedge clk);
    #1;
    if (expected.size() > 2) begin
      if (errors < 5) $display("pl_skid: %0d entries held, limit 2", expected.size());
      errors++;
    end
  endtask

  // Offer a new word or hold the current one
  task automatic drive_source(int unsigned valid_percent);
    if (in_valid && !in_taken) return;
    if (in_taken) next_value++;
    in_valid = $urandom_range(99) < valid_percent;
    in_data  = in_valid ? next_value : WIDTH'($urandom);
  endtask

  task automatic random_run(string name, int unsigned valid_percent, int unsigned ready_percent);
    for (int cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      drive_source(valid_percent);
      out_ready = $urandom_range(99) < ready_percent;
      clock_edge();
    end
    drain(name);
  endtask

  // Empty the buffer and check nothing is left
  task automatic drain(string name);
    if (in_taken) next_value++;
    while (in_valid && !in_taken) begin
      out_ready = 1'b1;
      clock_edge();
      if (in_taken) next_value++;
    end
    in_valid  = 1'b0;
    out_ready = 1'b1;
    repeat (4) clock_edge();
    if (expected.size() != 0 || out_valid) begin
      $display("pl_skid %s: %0d words lost", name, expected.size());
      errors++;
      expected.delete();
    end
  endtask

  task automatic finish_case(string name);
    if (errors == 0) begin
      passed++;
      $display("pl_skid %s: passed (%0d sent, %0d received)", name, sent, received);
    end else begin
      failed++;
      $display("pl_skid %s: FAILED, %0d errors", name, errors);
    end
    errors = 0;
    sent = 0;
    received = 0;
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_taken = 1'b0;
    out_ready = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
    expected.delete();
  endtask

  initial begin
    int stalls;
    void'($urandom(SEED));
    in_data = '0;
    next_value = '0;
    sent = 0;
    received = 0;
    errors = 0;
    passed = 0;
    failed = 0;
    apply_reset();

    // Full throughput once ready
    in_valid  = 1'b1;
    out_ready = 1'b1;
    in_data   = next_value;
    clock_edge();
    stalls = 0;
    for (int cycle = 0; cycle < STREAM_CYCLES; cycle++) begin
      if (!in_ready || (cycle > 2 && !out_valid)) stalls++;
      drive_source(100);
      clock_edge();
    end
    drain("throughput");
    if (stalls != 0) begin
      $display("pl_skid throughput: %0d stalled cycles with both sides ready", stalls);
      errors++;
    end
    finish_case("full throughput");

    random_run("balanced", 50, 50);
    finish_case("balanced backpressure");

    random_run("output-stalled", 90, 20);
    finish_case("output stalled");

    random_run("input-starved", 20, 90);
    finish_case("input starved");

    // Reset under traffic empties the buffer
    for (int cycle = 0; cycle < 500; cycle++) begin
      drive_source(80);
      out_ready = $urandom_range(99) < 30;
      clock_edge();
    end
    apply_reset();
    if (out_valid || in_ready) begin
      $display("pl_skid reset: out_valid=%b in_ready=%b right after reset", out_valid, in_ready);
      errors++;
    end
    in_valid = 1'b0;
    clock_edge();
    if (!in_ready) begin
      $display("pl_skid reset: in_ready low after reset released");
      errors++;
    end
    random_run("after-reset", 60, 60);
    finish_case("reset under traffic");

    $display("pl_skid: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "pl_skid: failures");
    $finish;
  end

endmodule
