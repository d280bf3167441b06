// Random traffic and model for one two-port RAM

module pl_ram_macro_two_port #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 16,
    parameter  int unsigned CYCLES = 1000,
    parameter  string       NAME   = "1r1w",
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic clk,
    output logic passed,
    output logic done
);

  logic              read_enable;
  logic [ADDR_W-1:0] read_addr;
  logic [ WIDTH-1:0] read_data;
  logic              write_enable;
  logic [ADDR_W-1:0] write_addr;
  logic [ WIDTH-1:0] write_data;

  logic [ WIDTH-1:0] model                [DEPTH];
  logic [ WIDTH-1:0] expected;
  logic              expected_known;
  int                checks;
  int                bypasses;
  int                errors;

  pl_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk         (clk),
      .read_enable (read_enable),
      .read_addr   (read_addr),
      .read_data   (read_data),
      .write_enable(write_enable),
      .write_addr  (write_addr),
      .write_data  (write_data)
  );

  function automatic logic [WIDTH-1:0] random_data();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // Drive one cycle, then check the read port, which must hold between reads
  task automatic step(logic read, int unsigned raddr, logic write, int unsigned waddr);
    logic [WIDTH-1:0] next_expected;
    logic [WIDTH-1:0] data;

    data = random_data();
    read_enable = read;
    read_addr = ADDR_W'(raddr);
    write_enable = write;
    write_addr = ADDR_W'(waddr);
    write_data = data;
    next_expected = model[raddr];
    if (write) model[waddr] = data;
    @(posedge clk);
    #1;
    if (read) begin
      expected = next_expected;
      expected_known = 1'b1;
    end
    if (expected_known) begin
      checks++;
      if (read_data !== expected) begin
        if (errors < 5) $display("pl_ram_macro %s: read %h, expected %h", NAME, read_data, expected);
        errors++;
      end
    end
  endtask

  initial begin
    int unsigned last_write;
    int unsigned raddr;
    int unsigned waddr;

    passed = 1'b0;
    done = 1'b0;
    read_enable = 1'b0;
    write_enable = 1'b0;
    read_addr = '0;
    write_addr = '0;
    write_data = '0;
    expected_known = 1'b0;
    checks = 0;
    bypasses = 0;
    errors = 0;
    last_write = 0;
    repeat (2) @(posedge clk);
    #1;

    // Fill, then read back while rewriting the same word
    for (int unsigned address = 0; address < DEPTH; address++) step(1'b0, 0, 1'b1, address);
    for (int unsigned address = 0; address < DEPTH; address++) step(1'b1, address, 1'b1, address);

    // Random traffic, often reading what the last two cycles wrote
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      waddr = $urandom_range(DEPTH - 1);
      case ($urandom_range(9))
        0, 1, 2: raddr = last_write;
        3: raddr = waddr;
        default: raddr = $urandom_range(DEPTH - 1);
      endcase
      if (raddr == last_write) bypasses++;
      step($urandom_range(99) < 60, raddr, $urandom_range(99) < 60, waddr);
      last_write = waddr;
    end

    passed = (errors == 0) && (checks > 0);
    $display("pl_ram_macro %s: %s (%0d cycles checked, %0d reads near a write, %0d errors)", NAME,
             passed ? "passed" : "FAILED", checks, bypasses, errors);
    done = 1'b1;
  end

endmodule
