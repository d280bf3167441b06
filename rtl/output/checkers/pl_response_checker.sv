// Response port checker

module pl_response_checker
  import pl_pkg::*;
#(
    parameter int unsigned NUM_SOURCES = 1 + NUM_SESSIONS
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      lane_valid,
    input logic    [NUM_SOURCES-1:0] source_valid,
    input logic    [NUM_SOURCES-1:0] source_ready,
    input pl_rsp_t [NUM_SOURCES-1:0] source_rsp,
    input logic                      credit,
    input logic                      response_tvalid,
    input logic                      response_tready,
    input logic    [     BEAT_W-1:0] response_tdata,
    input logic                      response_tlast,
    input logic                      push,
    input logic                      queue_full
);

  logic beat_q;

  pl_axis_checker #(
      .DATA_W(BEAT_W)
  ) u_response_axis (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(response_tvalid),
      .tready(response_tready),
      .tdata (response_tdata),
      .tlast (response_tlast)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= 1'b0;
    end else if (response_tvalid && response_tready) begin
      beat_q <= !beat_q;
    end
  end

  // Check two beats per response
  assert property (@(posedge clk) disable iff (!rst_n) response_tvalid |-> response_tlast == beat_q)
  else $error("pl_response_checker: tlast not on the second beat");

  assert property (@(posedge clk) disable iff (!rst_n)
      response_tvalid && !beat_q |-> response_tdata[3:0] inside {RSP_ACK, RSP_REJECT})
  else $error("pl_response_checker: response of unknown kind");

  // Return one credit per response, the cycle after its last beat
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> credit == $past(
      response_tvalid && response_tready && response_tlast
  ))
  else $error("pl_response_checker: credit pulse does not follow a last beat");

  // Rely on the framer credits for queue space
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !queue_full)
  else $error("pl_response_checker: response queue overflow");

  // Write once per cycle, the lane first, and never lose a lane reject
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(source_ready))
  else $error("pl_response_checker: two sources written in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) lane_valid |-> source_ready == '0 && push)
  else $error("pl_response_checker: lane reject not written at once");

  assert property (@(posedge clk) disable iff (!rst_n) (source_ready & ~source_valid) == '0)
  else $error("pl_response_checker: ready to a source without a response");

  assert property (@(posedge clk) disable iff (!rst_n) !lane_valid && source_valid != '0 |-> push)
  else $error("pl_response_checker: waiting response not written");

  // Hold each source response until it is taken
  for (genvar s = 0; s < NUM_SOURCES; s++) begin : g_source
    assert property (@(posedge clk) disable iff (!rst_n)
        source_valid[s] && !source_ready[s] |=> source_valid[s] && $stable(
        source_rsp[s]
    ))
    else $error("pl_response_checker: source %0d response changed before it was taken", s);
  end

endmodule
