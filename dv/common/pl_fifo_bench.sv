// FIFO bench for one depth

module pl_fifo_bench #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned SEED  = 1
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   passed,
    output int   failed
);

  localparam int unsigned WIDTH = 16;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned RANDOM_CYCLES = 4000;

  logic               rst_n;
  logic               push;
  logic [  WIDTH-1:0] push_data;
  logic               pop;
  logic [  WIDTH-1:0] pop_data;
  logic               empty;
  logic               full;
  logic [COUNT_W-1:0] count;

  logic [  WIDTH-1:0] model     [$];
  int                 errors;
  int                 pushes;
  int                 pops;

  pl_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .full     (full),
      .count    (count)
  );

  // Compare outputs with the queue model
  task automatic check_outputs(string name);
    if (empty !== (model.size() == 0) || full !== (model.size() == DEPTH) ||
        count !== COUNT_W'(model.size())) begin
      if (errors < 5) begin
        $display("pl_fifo[%0d] %s: flags empty=%b full=%b count=%0d, model holds %0d", DEPTH, name,
                 empty, full, count, model.size());
      end
      errors++;
    end else if (model.size() != 0 && pop_data !== model[0]) begin
      if (errors < 5) begin
        $display("pl_fifo[%0d] %s: head %h, model head %h", DEPTH, name, pop_data, model[0]);
      end
      errors++;
    end
  endtask

  // Drive one cycle and update the model
  task automatic step(string name, logic push_request, logic pop_request);
    push = push_request;
    pop = pop_request;
    push_data = WIDTH'($urandom);
    check_outputs(name);
    @(posedge clk);
    #1;
    if (pop_request) begin
      void'(model.pop_front());
      pops++;
    end
    if (push_request) begin
      model.push_back(push_data);
      pushes++;
    end
    push = 1'b0;
    pop  = 1'b0;
  endtask

  // Random traffic; illegal requests are never driven
  task automatic random_traffic(string name, int unsigned push_percent, int unsigned pop_percent);
    logic push_request;
    logic pop_request;
    for (int cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      pop_request  = model.size() != 0 && ($urandom_range(99) < pop_percent);
      push_request = ($urandom_range(99) < push_percent) && (model.size() < DEPTH || pop_request);
      step(name, push_request, pop_request);
    end
    check_outputs(name);
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
    model.delete();
  endtask

  task automatic finish_case(string name);
    if (errors == 0) begin
      passed++;
      $display("pl_fifo[%0d] %s: passed (%0d pushes, %0d pops)", DEPTH, name, pushes, pops);
    end else begin
      failed++;
      $display("pl_fifo[%0d] %s: FAILED, %0d mismatches", DEPTH, name, errors);
    end
    errors = 0;
    pushes = 0;
    pops   = 0;
  endtask

  initial begin
    rst_n = 1'b0;
    push = 1'b0;
    pop = 1'b0;
    push_data = '0;
    done = 1'b0;
    passed = 0;
    failed = 0;
    errors = 0;
    pushes = 0;
    pops = 0;
    wait (start);
    void'($urandom(SEED));
    apply_reset();

    // Fill to full, then drain
    for (int i = 0; i < DEPTH; i++) step("fill", 1'b1, 1'b0);
    check_outputs("fill");
    step("fill", 1'b1, 1'b1);
    for (int i = 0; i < DEPTH; i++) step("fill", 1'b0, 1'b1);
    check_outputs("fill");
    finish_case("fill and drain");

    random_traffic("balanced", 50, 50);
    finish_case("balanced random");

    random_traffic("push-heavy", 85, 30);
    finish_case("push-heavy random");

    random_traffic("pop-heavy", 30, 85);
    finish_case("pop-heavy random");

    // Reset under traffic leaves the FIFO empty
    random_traffic("reset", 70, 40);
    apply_reset();
    check_outputs("reset");
    random_traffic("reset", 60, 60);
    finish_case("reset under traffic");

    done = 1'b1;
  end

endmodule
