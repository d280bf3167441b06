// RAM wrapper testbench

module pl_ram_tb;

  localparam int unsigned WIDTH = 24;
  localparam int unsigned DEPTH = 48;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned RANDOM_CYCLES = 20000;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned SEED = 5;

  logic              clk;

  // Two-port signals
  logic              read_enable;
  logic [ADDR_W-1:0] read_addr;
  logic [ WIDTH-1:0] read_data;
  logic              write_enable;
  logic [ADDR_W-1:0] write_addr;
  logic [ WIDTH-1:0] write_data;

  // One-port signals
  logic              port_enable;
  logic              port_write_enable;
  logic [ADDR_W-1:0] port_addr;
  logic [ WIDTH-1:0] port_write_data;
  logic [ WIDTH-1:0] port_read_data;

  logic [ WIDTH-1:0] model_two_port      [DEPTH];
  logic [ WIDTH-1:0] model_one_port      [DEPTH];
  logic [ WIDTH-1:0] expected_read;
  logic [ WIDTH-1:0] expected_port_read;
  logic              expected_known;
  logic              expected_port_known;
  int                checks;
  int                collisions;
  int                errors;
  int                passed;
  int                failed;

  pl_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_two_port (
      .clk         (clk),
      .read_enable (read_enable),
      .read_addr   (read_addr),
      .read_data   (read_data),
      .write_enable(write_enable),
      .write_addr  (write_addr),
      .write_data  (write_data)
  );

  pl_ram_1rw #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_one_port (
      .clk         (clk),
      .enable      (port_enable),
      .write_enable(port_write_enable),
      .addr        (port_addr),
      .write_data  (port_write_data),
      .read_data   (port_read_data)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("pl_ram: watchdog expired after %0d cycles", WATCHDOG_CYCLES);
    $fatal(1, "pl_ram: 0 passed, 1 failed");
  end

  // Apply one cycle to the two-port RAM and check its read a cycle later
  task automatic two_port_cycle(logic read_request, int unsigned raddr, logic write_request,
                                int unsigned waddr, logic [WIDTH-1:0] wdata);
    read_enable = read_request;
    read_addr = ADDR_W'(raddr);
    write_enable = write_request;
    write_addr = ADDR_W'(waddr);
    write_data = wdata;
    if (read_request) begin
      expected_read  = model_two_port[raddr];
      expected_known = 1'b1;
      if (write_request && raddr == waddr) collisions++;
    end
    if (write_request) model_two_port[waddr] = wdata;
    @(posedge clk);
    #1;
    read_enable  = 1'b0;
    write_enable = 1'b0;
    if (expected_known) begin
      checks++;
      if (read_data !== expected_read) begin
        if (errors < 5) $display("pl_ram_1r1w: read %h, expected %h", read_data, expected_read);
        errors++;
      end
    end
  endtask

  task automatic one_port_cycle(logic request, logic write, int unsigned addr,
                                logic [WIDTH-1:0] wdata);
    port_enable = request;
    port_write_enable = write;
    port_addr = ADDR_W'(addr);
    port_write_data = wdata;
    if (request && !write) begin
      expected_port_read  = model_one_port[addr];
      expected_port_known = 1'b1;
    end
    if (request && write) model_one_port[addr] = wdata;
    @(posedge clk);
    #1;
    port_enable = 1'b0;
    port_write_enable = 1'b0;
    if (expected_port_known) begin
      checks++;
      if (port_read_data !== expected_port_read) begin
        if (errors < 5) begin
          $display("pl_ram_1rw: read %h, expected %h", port_read_data, expected_port_read);
        end
        errors++;
      end
    end
  endtask

  task automatic finish_case(string name);
    if (errors == 0 && checks != 0) begin
      passed++;
      $display("pl_ram %s: passed (%0d reads checked, %0d same-address)", name, checks, collisions);
    end else begin
      failed++;
      $display("pl_ram %s: FAILED, %0d errors in %0d reads", name, errors, checks);
    end
    errors = 0;
    checks = 0;
    collisions = 0;
  endtask

  initial begin
    void'($urandom(SEED));
    read_enable = 1'b0;
    write_enable = 1'b0;
    read_addr = '0;
    write_addr = '0;
    write_data = '0;
    port_enable = 1'b0;
    port_write_enable = 1'b0;
    port_addr = '0;
    port_write_data = '0;
    expected_read = '0;
    expected_port_read = '0;
    expected_known = 1'b0;
    expected_port_known = 1'b0;
    checks = 0;
    collisions = 0;
    errors = 0;
    passed = 0;
    failed = 0;
    repeat (2) @(posedge clk);
    #1;

    // Write every word, then read it back
    for (int a = 0; a < DEPTH; a++) two_port_cycle(1'b0, 0, 1'b1, a, WIDTH'($urandom));
    for (int a = 0; a < DEPTH; a++) two_port_cycle(1'b1, a, 1'b0, 0, '0);
    finish_case("1r1w write then read");

    // Read and write the same address in one cycle
    for (int i = 0; i < 200; i++) begin
      int unsigned address = $urandom_range(DEPTH - 1);
      two_port_cycle(1'b1, address, 1'b1, address, WIDTH'($urandom));
      two_port_cycle(1'b1, address, 1'b0, 0, '0);
    end
    finish_case("1r1w read during write");

    // Random traffic, read data held while idle
    for (int cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      two_port_cycle($urandom_range(99) < 60, $urandom_range(DEPTH - 1), $urandom_range(99) < 50,
                     $urandom_range(DEPTH - 1), WIDTH'($urandom));
    end
    finish_case("1r1w random");

    // Single port: fill, read back, then random with read data held through writes
    for (int a = 0; a < DEPTH; a++) one_port_cycle(1'b1, 1'b1, a, WIDTH'($urandom));
    for (int a = 0; a < DEPTH; a++) one_port_cycle(1'b1, 1'b0, a, '0);
    for (int cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      one_port_cycle($urandom_range(99) < 70, $urandom_range(99) < 40, $urandom_range(DEPTH - 1),
                     WIDTH'($urandom));
    end
    finish_case("1rw random");

    $display("pl_ram: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "pl_ram: failures");
    $finish;
  end

endmodule
