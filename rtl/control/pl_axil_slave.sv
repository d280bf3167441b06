// AXI4-Lite slave front end

module pl_axil_slave
  import pl_pkg::*;
  import pl_control_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     awvalid,
    output logic                     awready,
    input  logic [  AXIL_ADDR_W-1:0] awaddr,
    input  logic [              2:0] awprot,
    input  logic                     wvalid,
    output logic                     wready,
    input  logic [  AXIL_DATA_W-1:0] wdata,
    input  logic [AXIL_DATA_W/8-1:0] wstrb,
    output logic                     bvalid,
    input  logic                     bready,
    output logic [              1:0] bresp,
    input  logic                     arvalid,
    output logic                     arready,
    input  logic [  AXIL_ADDR_W-1:0] araddr,
    input  logic [              2:0] arprot,
    output logic                     rvalid,
    input  logic                     rready,
    output logic [  AXIL_DATA_W-1:0] rdata,
    output logic [              1:0] rresp,
    output logic                     write_valid,
    output logic [  AXIL_ADDR_W-1:0] write_addr,
    output logic [  AXIL_DATA_W-1:0] write_data,
    output logic [AXIL_DATA_W/8-1:0] write_strb,
    input  logic                     write_error,
    output logic                     read_request,
    output logic [  AXIL_ADDR_W-1:0] read_addr,
    input  logic                     read_issue,
    input  logic                     read_done,
    input  logic [  AXIL_DATA_W-1:0] read_data,
    input  logic                     read_error,
    output logic [  AXIL_ADDR_W-1:0] error_addr
);

  logic active_q;
  logic aw_held_q;
  logic [AXIL_ADDR_W-1:0] aw_addr_q;
  logic w_held_q;
  logic [AXIL_DATA_W-1:0] w_data_q;
  logic [AXIL_DATA_W/8-1:0] w_strb_q;
  logic b_valid_q;
  logic [1:0] b_resp_q;

  logic ar_held_q;
  logic read_wait_q;
  logic [AXIL_ADDR_W-1:0] ar_addr_q;
  logic r_valid_q;
  logic [AXIL_DATA_W-1:0] r_data_q;
  logic [1:0] r_resp_q;
  logic [AXIL_ADDR_W-1:0] error_addr_q;

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  logic ar_fire;
  logic r_fire;

  // Hold ready low through reset and the cycle after it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Allow one write and one read outstanding
  assign awready = active_q && !aw_held_q && !b_valid_q;
  assign wready  = active_q && !w_held_q && !b_valid_q;
  assign arready = active_q && !ar_held_q && !read_wait_q && !r_valid_q;

  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = b_valid_q && bready;
  assign ar_fire = arvalid && arready;
  assign r_fire  = r_valid_q && rready;

  // Hold address and data until both are in, independently accepted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
    end else if (aw_fire || write_valid) begin
      aw_held_q <= aw_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      aw_addr_q <= awaddr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_held_q <= 1'b0;
    end else if (w_fire || write_valid) begin
      w_held_q <= w_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (w_fire) begin
      w_data_q <= wdata;
      w_strb_q <= wstrb;
    end
  end

  // Perform the write once both halves are held
  assign write_valid = aw_held_q && w_held_q;
  assign write_addr  = aw_addr_q;
  assign write_data  = w_data_q;
  assign write_strb  = w_strb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
      b_resp_q  <= RESP_OKAY;
    end else if (write_valid) begin
      b_valid_q <= 1'b1;
      b_resp_q  <= write_error ? RESP_SLVERR : RESP_OKAY;
    end else if (b_fire) begin
      b_valid_q <= 1'b0;
    end
  end

  assign bvalid = b_valid_q;
  assign bresp  = b_resp_q;

  // Hold the read request until the shared pipeline issues it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held_q   <= 1'b0;
      read_wait_q <= 1'b0;
    end else begin
      if (ar_fire || read_issue) begin
        ar_held_q <= ar_fire;
      end
      if (read_issue || read_done) begin
        read_wait_q <= read_issue;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_fire) begin
      ar_addr_q <= araddr;
    end
  end

  assign read_request = ar_held_q;
  assign read_addr = ar_addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      r_data_q  <= '0;
      r_resp_q  <= RESP_OKAY;
    end else if (read_done) begin
      r_valid_q <= 1'b1;
      r_data_q  <= read_data;
      r_resp_q  <= read_error ? RESP_SLVERR : RESP_OKAY;
    end else if (r_fire) begin
      r_valid_q <= 1'b0;
    end
  end

  assign rvalid = r_valid_q;
  assign rdata  = r_data_q;
  assign rresp  = r_resp_q;

  // Record the address of the last error, the write's when both fail in one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_addr_q <= '0;
    end else if (write_valid && write_error) begin
      error_addr_q <= aw_addr_q;
    end else if (read_done && read_error) begin
      error_addr_q <= ar_addr_q;
    end
  end

  assign error_addr = error_addr_q;

endmodule
