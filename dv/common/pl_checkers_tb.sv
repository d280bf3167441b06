// Checker testbench

module pl_checkers_tb;

  localparam int unsigned DATA_W = 16;
  localparam int unsigned ADDR_W = 16;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned COUNT_W = $clog2(FIFO_DEPTH + 1);

  logic                    clk;
  logic                    rst_n;
  string                   scenario;

  // Stream
  logic                    tvalid;
  logic                    tready;
  logic  [     DATA_W-1:0] tdata;
  logic                    tlast;

  // Register port
  logic                    awvalid;
  logic                    awready;
  logic  [     ADDR_W-1:0] awaddr;
  logic                    wvalid;
  logic                    wready;
  logic  [AXIL_DATA_W-1:0] wdata;
  logic                    bvalid;
  logic                    bready;
  logic                    arvalid;
  logic                    arready;
  logic  [     ADDR_W-1:0] araddr;
  logic                    rvalid;
  logic                    rready;
  logic  [AXIL_DATA_W-1:0] rdata;

  // FIFO, checked through its bind
  logic                    push;
  logic                    pop;
  logic  [     DATA_W-1:0] pop_data;
  logic                    empty;
  logic                    full;
  logic  [    COUNT_W-1:0] count;

  pl_axis_checker #(
      .DATA_W(DATA_W)
  ) u_axis_checker (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(tvalid),
      .tready(tready),
      .tdata (tdata),
      .tlast (tlast)
  );

  pl_axil_checker #(
      .ADDR_W(ADDR_W),
      .DATA_W(AXIL_DATA_W)
  ) u_axil_checker (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(awvalid),
      .awready(awready),
      .awaddr (awaddr),
      .awprot (3'd0),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (4'hF),
      .bvalid (bvalid),
      .bready (bready),
      .bresp  (2'd0),
      .arvalid(arvalid),
      .arready(arready),
      .araddr (araddr),
      .arprot (3'd0),
      .rvalid (rvalid),
      .rready (rready),
      .rdata  (rdata),
      .rresp  (2'd0)
  );

  pl_fifo #(
      .WIDTH(DATA_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(tdata),
      .pop      (pop),
      .pop_data (pop_data),
      .empty    (empty),
      .full     (full),
      .count    (count)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  task automatic idle();
    tvalid = 1'b0;
    tready = 1'b0;
    tdata = '0;
    tlast = 1'b0;
    awvalid = 1'b0;
    awready = 1'b0;
    awaddr = '0;
    wvalid = 1'b0;
    wready = 1'b0;
    wdata = '0;
    bvalid = 1'b0;
    bready = 1'b0;
    arvalid = 1'b0;
    arready = 1'b0;
    araddr = '0;
    rvalid = 1'b0;
    rready = 1'b0;
    rdata = '0;
    push = 1'b0;
    pop = 1'b0;
  endtask

  task automatic cycle();
    @(posedge clk);
    #1;
  endtask

  // Legal traffic on every interface, with stalls
  task automatic legal();
    tvalid = 1'b1;
    tdata  = 16'h1234;
    tlast  = 1'b0;
    cycle();
    tready = 1'b1;
    cycle();
    tdata = 16'h5678;
    tlast = 1'b1;
    cycle();
    tvalid  = 1'b0;
    tready  = 1'b0;
    awvalid = 1'b1;
    awaddr  = 16'h0040;
    wvalid  = 1'b1;
    wdata   = 32'hCAFE_0001;
    cycle();
    awready = 1'b1;
    wready  = 1'b1;
    cycle();
    awvalid = 1'b0;
    wvalid  = 1'b0;
    awready = 1'b0;
    wready  = 1'b0;
    bvalid  = 1'b1;
    cycle();
    bready = 1'b1;
    cycle();
    bvalid  = 1'b0;
    bready  = 1'b0;
    arvalid = 1'b1;
    araddr  = 16'h0004;
    arready = 1'b1;
    cycle();
    arvalid = 1'b0;
    arready = 1'b0;
    rvalid  = 1'b1;
    rdata   = 32'h504C_5054;
    cycle();
    rready = 1'b1;
    cycle();
    rvalid = 1'b0;
    rready = 1'b0;
    push   = 1'b1;
    cycle();
    cycle();
    pop = 1'b1;
    cycle();
    push = 1'b0;
    cycle();
    cycle();
    pop = 1'b0;
    cycle();
  endtask

  initial begin
    if (!$value$plusargs("scenario=%s", scenario)) scenario = "legal";
    $display("pl_checkers: scenario %s", scenario);
    idle();
    rst_n = 1'b0;
    repeat (2) cycle();
    rst_n = 1'b1;
    cycle();
    legal();

    // Break one rule
    case (scenario)
      "legal": ;
      "axis-valid-dropped": begin
        tvalid = 1'b1;
        cycle();
        tvalid = 1'b0;
      end
      "axis-data-changed": begin
        tvalid = 1'b1;
        cycle();
        tdata = 16'hBEEF;
      end
      "axis-valid-unknown": tvalid = 1'bx;
      "axil-aw-dropped": begin
        awvalid = 1'b1;
        cycle();
        awvalid = 1'b0;
      end
      "axil-w-changed": begin
        wvalid = 1'b1;
        cycle();
        wdata = 32'h1;
      end
      "axil-b-unrequested": bvalid = 1'b1;
      "axil-r-unrequested": rvalid = 1'b1;
      "axil-r-dropped": begin
        arvalid = 1'b1;
        arready = 1'b1;
        cycle();
        arvalid = 1'b0;
        arready = 1'b0;
        rvalid  = 1'b1;
        cycle();
        rvalid = 1'b0;
      end
      "fifo-pop-empty": pop = 1'b1;
      "fifo-push-full": begin
        push = 1'b1;
        repeat (FIFO_DEPTH) cycle();
      end
      default: $fatal(1, "pl_checkers: unknown scenario %s", scenario);
    endcase
    repeat (3) cycle();
    $display("pl_checkers: scenario %s ran without an assertion", scenario);
    $finish;
  end

endmodule
