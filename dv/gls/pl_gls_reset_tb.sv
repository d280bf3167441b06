// Netlist reset from unknown state

module pl_gls_reset_tb;
  import pl_pkg::*;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 2000;

  logic                                  clk = 1'b0;
  logic                                  rst_n;
  logic [TOD_W-1:0]                      tod;

  logic [NUM_PORTS-1:0]                  ingress_tready;
  logic [NUM_PORTS-1:0]                  response_tvalid;
  logic [NUM_PORTS-1:0][63:0]            response_tdata;
  logic [NUM_PORTS-1:0]                  response_tlast;
  logic [NUM_SESSIONS-1:0]               egress_tvalid;
  logic [NUM_SESSIONS-1:0][63:0]         egress_tdata;
  logic [NUM_SESSIONS-1:0]               egress_tlast;
  logic [NUM_SESSIONS-1:0]               echo_tready;
  logic                                  dropcopy_tready;
  logic                                  refprice_tready;
  logic                                  desk_awready;
  logic                                  desk_wready;
  logic                                  desk_bvalid;
  logic [1:0]                            desk_bresp;
  logic                                  desk_arready;
  logic                                  desk_rvalid;
  logic [AXIL_DATA_W-1:0]                desk_rdata;
  logic [1:0]                            desk_rresp;
  logic                                  safety_awready;
  logic                                  safety_wready;
  logic                                  safety_bvalid;
  logic [1:0]                            safety_bresp;
  logic                                  safety_arready;
  logic                                  safety_rvalid;
  logic [AXIL_DATA_W-1:0]                safety_rdata;
  logic [1:0]                            safety_rresp;
  logic [NUM_SESSIONS-1:0]               session_inhibit;

  // Control outputs that must be known once reset ends
  logic [NUM_PORTS+NUM_PORTS+NUM_SESSIONS+NUM_SESSIONS+2+NUM_SESSIONS+10-1:0] control;
  assign control = {
    ingress_tready,
    response_tvalid,
    egress_tvalid,
    echo_tready,
    dropcopy_tready,
    refprice_tready,
    session_inhibit,
    desk_awready,
    desk_wready,
    desk_bvalid,
    desk_arready,
    desk_rvalid,
    safety_awready,
    safety_wready,
    safety_bvalid,
    safety_arready,
    safety_rvalid
  };

  pl_top u_top (
      .clk            (clk),
      .rst_n          (rst_n),
      .tod            (tod),
      .ingress_tvalid ('0),
      .ingress_tready (ingress_tready),
      .ingress_tdata  ('0),
      .ingress_tlast  ('0),
      .response_tvalid(response_tvalid),
      .response_tready('1),
      .response_tdata (response_tdata),
      .response_tlast (response_tlast),
      .egress_tvalid  (egress_tvalid),
      .egress_tready  ('1),
      .egress_tdata   (egress_tdata),
      .egress_tlast   (egress_tlast),
      .echo_tvalid    ('0),
      .echo_tready    (echo_tready),
      .echo_tdata     ('0),
      .echo_tlast     ('0),
      .dropcopy_tvalid(1'b0),
      .dropcopy_tready(dropcopy_tready),
      .dropcopy_tdata ('0),
      .dropcopy_tlast (1'b0),
      .refprice_tvalid(1'b0),
      .refprice_tready(refprice_tready),
      .refprice_tdata ('0),
      .refprice_tlast (1'b0),
      .desk_awvalid   (1'b0),
      .desk_awready   (desk_awready),
      .desk_awaddr    ('0),
      .desk_awprot    ('0),
      .desk_wvalid    (1'b0),
      .desk_wready    (desk_wready),
      .desk_wdata     ('0),
      .desk_wstrb     ('0),
      .desk_bvalid    (desk_bvalid),
      .desk_bready    (1'b1),
      .desk_bresp     (desk_bresp),
      .desk_arvalid   (1'b0),
      .desk_arready   (desk_arready),
      .desk_araddr    ('0),
      .desk_arprot    ('0),
      .desk_rvalid    (desk_rvalid),
      .desk_rready    (1'b1),
      .desk_rdata     (desk_rdata),
      .desk_rresp     (desk_rresp),
      .safety_awvalid (1'b0),
      .safety_awready (safety_awready),
      .safety_awaddr  ('0),
      .safety_awprot  ('0),
      .safety_wvalid  (1'b0),
      .safety_wready  (safety_wready),
      .safety_wdata   ('0),
      .safety_wstrb   ('0),
      .safety_bvalid  (safety_bvalid),
      .safety_bready  (1'b1),
      .safety_bresp   (safety_bresp),
      .safety_arvalid (1'b0),
      .safety_arready (safety_arready),
      .safety_araddr  ('0),
      .safety_arprot  ('0),
      .safety_rvalid  (safety_rvalid),
      .safety_rready  (1'b1),
      .safety_rdata   (safety_rdata),
      .safety_rresp   (safety_rresp),
      .session_inhibit(session_inhibit)
  );

  always #0.938 clk = ~clk;

  // Advance the time of day every cycle
  always @(posedge clk) begin
    tod <= tod + 1'b1;
  end

  initial begin
    int unsigned unknown_cycles;
    int unsigned ready_cycle;

    // Hold reset from the unknown power-up state
    $display("gls reset: holding reset for %0d cycles", RESET_CYCLES);
    tod = '0;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #0.2 rst_n = 1'b1;
    $display("gls reset: reset released at %0t", $time);

    // Check every control output on every cycle after release
    unknown_cycles = 0;
    ready_cycle = 0;
    for (int cycle = 1; cycle <= CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        if (unknown_cycles < 8) begin
          $display("gls reset: cycle %0d after release, unknown control bits %b", cycle, control);
        end
        unknown_cycles++;
      end
      if (ready_cycle == 0 && (&ingress_tready) === 1'b1) begin
        ready_cycle = cycle;
      end
    end

    // Report
    if (unknown_cycles != 0) begin
      $error("gls reset: control outputs unknown on %0d of %0d cycles after reset", unknown_cycles,
             CHECK_CYCLES);
    end else begin
      $display("gls reset: every control output known on all %0d cycles after reset", CHECK_CYCLES);
    end
    if (ready_cycle == 0) begin
      $error("gls reset: the ingress ports never became ready");
    end else begin
      $display("gls reset: every ingress port ready %0d cycles after release", ready_cycle);
    end
    $display("gls reset: %s", unknown_cycles == 0 && ready_cycle != 0 ? "PASS" : "FAIL");
    $finish;
  end

endmodule
