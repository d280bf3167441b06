// Random traffic and model for one single-port RAM

module pl_ram_macro_one_port #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 16,
    parameter  int unsigned CYCLES = 1000,
    parameter  string       NAME   = "1rw",
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic clk,
    output logic passed,
    output logic done
);

  logic              enable;
  logic              write_enable;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] write_data;
  logic [ WIDTH-1:0] read_data;

  logic [ WIDTH-1:0] model         [DEPTH];
  logic [ WIDTH-1:0] expected;
  logic              expected_known;
  int                checks;
  int                errors;

  pl_ram_1rw #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk         (clk),
      .enable      (enable),
      .write_enable(write_enable),
      .addr        (addr),
      .write_data  (write_data),
      .read_data   (read_data)
  );

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // Drive one cycle, then check the read port, which must hold through writes
  task automatic step(logic request, logic write, int unsigned address);
    logic [WIDTH-1:0] data;

    data = random_data();
    enable = request;
    write_enable = write;
    addr = ADDR_W'(address);
    write_data = data;
    if (request && !write) begin
      expected = model[address];
      expected_known = 1'b1;
    end
    if (request && write) model[address] = data;
    @(posedge clk);
    #1;
    if (expected_known) begin
      checks++;
      if (read_data !== expected) begin
        if (errors < 5) $display("pl_ram_macro %s: read %h, expected %h", NAME, read_data, expected);
        errors++;
      end
    end
  endtask

  initial begin
    passed = 1'b0;
    done = 1'b0;
    enable = 1'b0;
    write_enable = 1'b0;
    addr = '0;
    write_data = '0;
    expected_known = 1'b0;
    checks = 0;
    errors = 0;
    repeat (2) @(posedge clk);
    #1;

    // Fill and read back
    for (int unsigned address = 0; address < DEPTH; address++) step(1'b1, 1'b1, address);
    for (int unsigned address = 0; address < DEPTH; address++) step(1'b1, 1'b0, address);

    // Random traffic with idle and write cycles between reads
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      step($urandom_range(99) < 70, $urandom_range(99) < 40, $urandom_range(DEPTH - 1));
    end

    passed = (errors == 0) && (checks > 0);
    $display("pl_ram_macro %s: %s (%0d cycles checked, %0d errors)", NAME,
             passed ? "passed" : "FAILED", checks, errors);
    done = 1'b1;
  end

endmodule
