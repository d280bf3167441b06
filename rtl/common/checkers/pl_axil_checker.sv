// AXI4-Lite protocol checker

module pl_axil_checker #(
    parameter  int unsigned ADDR_W = 16,
    parameter  int unsigned DATA_W = 32,
    localparam int unsigned STRB_W = DATA_W / 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              awvalid,
    input logic              awready,
    input logic [ADDR_W-1:0] awaddr,
    input logic [       2:0] awprot,
    input logic              wvalid,
    input logic              wready,
    input logic [DATA_W-1:0] wdata,
    input logic [STRB_W-1:0] wstrb,
    input logic              bvalid,
    input logic              bready,
    input logic [       1:0] bresp,
    input logic              arvalid,
    input logic              arready,
    input logic [ADDR_W-1:0] araddr,
    input logic [       2:0] arprot,
    input logic              rvalid,
    input logic              rready,
    input logic [DATA_W-1:0] rdata,
    input logic [       1:0] rresp
);

  localparam int unsigned PENDING_W = 8;

  logic [PENDING_W-1:0] aw_pending_q;
  logic [PENDING_W-1:0] w_pending_q;
  logic [PENDING_W-1:0] ar_pending_q;
  logic                 aw_fire;
  logic                 w_fire;
  logic                 b_fire;
  logic                 ar_fire;
  logic                 r_fire;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;
  assign ar_fire = arvalid && arready;
  assign r_fire  = rvalid && rready;

  // Count accepted requests not yet answered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_pending_q <= '0;
      w_pending_q  <= '0;
      ar_pending_q <= '0;
    end else begin
      aw_pending_q <= aw_pending_q + PENDING_W'(aw_fire) - PENDING_W'(b_fire);
      w_pending_q  <= w_pending_q + PENDING_W'(w_fire) - PENDING_W'(b_fire);
      ar_pending_q <= ar_pending_q + PENDING_W'(ar_fire) - PENDING_W'(r_fire);
    end
  end

  // Valids known out of reset
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awvalid, wvalid, bvalid, arvalid, rvalid}
  ))
  else $error("pl_axil_checker: valid unknown");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awready, wready, bready, arready, rready}
  ))
  else $error("pl_axil_checker: ready unknown");

  // Write address channel
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid)
  else $error("pl_axil_checker: awvalid dropped before awready");

  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> $stable(
      awaddr
  ) && $stable(
      awprot
  ))
  else $error("pl_axil_checker: write address changed while stalled");

  // Write data channel
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid)
  else $error("pl_axil_checker: wvalid dropped before wready");

  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> $stable(
      wdata
  ) && $stable(
      wstrb
  ))
  else $error("pl_axil_checker: write data changed while stalled");

  // Write response channel
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid)
  else $error("pl_axil_checker: bvalid dropped before bready");

  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> $stable(bresp))
  else $error("pl_axil_checker: bresp changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
      bvalid |-> aw_pending_q != '0 && w_pending_q != '0)
  else $error("pl_axil_checker: write response without address and data");

  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> !$isunknown(bresp))
  else $error("pl_axil_checker: bresp unknown");

  // Read address channel
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid)
  else $error("pl_axil_checker: arvalid dropped before arready");

  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> $stable(
      araddr
  ) && $stable(
      arprot
  ))
  else $error("pl_axil_checker: read address changed while stalled");

  // Read data channel
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid)
  else $error("pl_axil_checker: rvalid dropped before rready");

  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> $stable(
      rdata
  ) && $stable(
      rresp
  ))
  else $error("pl_axil_checker: read data changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> ar_pending_q != '0)
  else $error("pl_axil_checker: read data without a read address");

  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> !$isunknown({rdata, rresp}))
  else $error("pl_axil_checker: read data unknown");

endmodule
