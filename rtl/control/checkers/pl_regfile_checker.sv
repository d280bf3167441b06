// Register file checker

module pl_regfile_checker
  import pl_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              desk_awvalid,
    input logic                              desk_awready,
    input logic          [  AXIL_ADDR_W-1:0] desk_awaddr,
    input logic          [              2:0] desk_awprot,
    input logic                              desk_wvalid,
    input logic                              desk_wready,
    input logic          [  AXIL_DATA_W-1:0] desk_wdata,
    input logic          [AXIL_DATA_W/8-1:0] desk_wstrb,
    input logic                              desk_bvalid,
    input logic                              desk_bready,
    input logic          [              1:0] desk_bresp,
    input logic                              desk_arvalid,
    input logic                              desk_arready,
    input logic          [  AXIL_ADDR_W-1:0] desk_araddr,
    input logic          [              2:0] desk_arprot,
    input logic                              desk_rvalid,
    input logic                              desk_rready,
    input logic          [  AXIL_DATA_W-1:0] desk_rdata,
    input logic          [              1:0] desk_rresp,
    input logic                              safety_awvalid,
    input logic                              safety_awready,
    input logic          [  AXIL_ADDR_W-1:0] safety_awaddr,
    input logic          [              2:0] safety_awprot,
    input logic                              safety_wvalid,
    input logic                              safety_wready,
    input logic          [  AXIL_DATA_W-1:0] safety_wdata,
    input logic          [AXIL_DATA_W/8-1:0] safety_wstrb,
    input logic                              safety_bvalid,
    input logic                              safety_bready,
    input logic          [              1:0] safety_bresp,
    input logic                              safety_arvalid,
    input logic                              safety_arready,
    input logic          [  AXIL_ADDR_W-1:0] safety_araddr,
    input logic          [              2:0] safety_arprot,
    input logic                              safety_rvalid,
    input logic                              safety_rready,
    input logic          [  AXIL_DATA_W-1:0] safety_rdata,
    input logic          [              1:0] safety_rresp,
    input logic                              reg_lane_req_valid,
    input pl_table_req_t                     reg_lane_req,
    input logic                              lane_reg_req_ready,
    input logic                              lane_reg_rsp_valid,
    input pl_table_rsp_t                     lane_reg_rsp,
    input pl_cfg_t                           cfg,
    input logic                              epoch_written
);

  logic [1:0] table_out_q;
  logic req_fire;

  // Protocol on both control ports
  pl_axil_checker #(
      .ADDR_W(AXIL_ADDR_W),
      .DATA_W(AXIL_DATA_W)
  ) u_desk_checker (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(desk_awvalid),
      .awready(desk_awready),
      .awaddr (desk_awaddr),
      .awprot (desk_awprot),
      .wvalid (desk_wvalid),
      .wready (desk_wready),
      .wdata  (desk_wdata),
      .wstrb  (desk_wstrb),
      .bvalid (desk_bvalid),
      .bready (desk_bready),
      .bresp  (desk_bresp),
      .arvalid(desk_arvalid),
      .arready(desk_arready),
      .araddr (desk_araddr),
      .arprot (desk_arprot),
      .rvalid (desk_rvalid),
      .rready (desk_rready),
      .rdata  (desk_rdata),
      .rresp  (desk_rresp)
  );

  pl_axil_checker #(
      .ADDR_W(AXIL_ADDR_W),
      .DATA_W(AXIL_DATA_W)
  ) u_safety_checker (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(safety_awvalid),
      .awready(safety_awready),
      .awaddr (safety_awaddr),
      .awprot (safety_awprot),
      .wvalid (safety_wvalid),
      .wready (safety_wready),
      .wdata  (safety_wdata),
      .wstrb  (safety_wstrb),
      .bvalid (safety_bvalid),
      .bready (safety_bready),
      .bresp  (safety_bresp),
      .arvalid(safety_arvalid),
      .arready(safety_arready),
      .araddr (safety_araddr),
      .arprot (safety_arprot),
      .rvalid (safety_rvalid),
      .rready (safety_rready),
      .rdata  (safety_rdata),
      .rresp  (safety_rresp)
  );

  // Nothing is accepted while in reset
  assert property (@(posedge clk) !rst_n |-> !desk_awready && !desk_wready && !desk_arready
      && !safety_awready && !safety_wready && !safety_arready)
  else $error("pl_regfile_checker: ready while in reset");

  // One outstanding write and one outstanding read per port
  assert property (@(posedge clk) disable iff (!rst_n) desk_bvalid |-> !desk_awready && !desk_wready)
  else $error("pl_regfile_checker: desk accepts a write with a response pending");

  assert property (@(posedge clk) disable iff (!rst_n)
      safety_bvalid |-> !safety_awready && !safety_wready)
  else $error("pl_regfile_checker: safety accepts a write with a response pending");

  assert property (@(posedge clk) disable iff (!rst_n) desk_rvalid |-> !desk_arready)
  else $error("pl_regfile_checker: desk accepts a read with data pending");

  assert property (@(posedge clk) disable iff (!rst_n) safety_rvalid |-> !safety_arready)
  else $error("pl_regfile_checker: safety accepts a read with data pending");

  // Table request handshake
  assign req_fire = reg_lane_req_valid && lane_reg_req_ready;

  assert property (@(posedge clk) disable iff (!rst_n)
      reg_lane_req_valid && !lane_reg_req_ready |=> reg_lane_req_valid && $stable(
      reg_lane_req
  ))
  else $error("pl_regfile_checker: table request changed before it was taken");

  // One table command per port in flight, answered once
  for (genvar p = 0; p < 2; p++) begin : g_table
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        table_out_q[p] <= 1'b0;
      end else if (req_fire && reg_lane_req.requester == 1'(p)) begin
        table_out_q[p] <= 1'b1;
      end else if (lane_reg_rsp_valid && lane_reg_rsp.requester == 1'(p)) begin
        table_out_q[p] <= 1'b0;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        reg_lane_req_valid && reg_lane_req.requester == 1'(p) |-> !table_out_q[p])
    else $error("pl_regfile_checker: second table command from port %0d", p);

    assert property (@(posedge clk) disable iff (!rst_n)
        lane_reg_rsp_valid && lane_reg_rsp.requester == 1'(p) |-> table_out_q[p])
    else $error("pl_regfile_checker: table response to port %0d without a command", p);
  end

  // The epoch is written once, and no session leaves inhibited before it
  assert property (@(posedge clk) disable iff (!rst_n) $past(epoch_written) |-> epoch_written)
  else $error("pl_regfile_checker: epoch written flag fell without a reset");

  assert property (@(posedge clk) disable iff (!rst_n) $past(epoch_written) |-> $stable(cfg.epoch))
  else $error("pl_regfile_checker: epoch changed by a second write");

  assert property (@(posedge clk) disable iff (!rst_n) !epoch_written |-> cfg.epoch == '0)
  else $error("pl_regfile_checker: epoch set without its write");

  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_session_mode
    assert property (@(posedge clk) disable iff (!rst_n) !cfg.session_mode[s][1] |-> epoch_written)
    else $error("pl_regfile_checker: session %0d enabled before the epoch was written", s);
  end

  // A memory error ends a command with the error bit, and only a write can repair
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_reg_rsp_valid && lane_reg_rsp.mem_error |-> lane_reg_rsp.error)
  else $error("pl_regfile_checker: table response with a memory error but no error");

  assert property (@(posedge clk) disable iff (!rst_n)
      reg_lane_req_valid && reg_lane_req.repair |-> reg_lane_req.write)
  else $error("pl_regfile_checker: repair sent without write");

  // Safety port never writes tables
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_lane_req_valid && reg_lane_req.requester |-> !reg_lane_req.write)
  else $error("pl_regfile_checker: table write from the safety port");

endmodule
