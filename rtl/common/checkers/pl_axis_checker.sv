// AXI-Stream protocol checker

module pl_axis_checker #(
    parameter int unsigned DATA_W = 64,
    parameter bit KNOWN_DATA = 1'b1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              tvalid,
    input logic              tready,
    input logic [DATA_W-1:0] tdata,
    input logic              tlast
);

  // Control known out of reset
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(tvalid))
  else $error("pl_axis_checker: tvalid unknown");

  assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown({tready, tlast}))
  else $error("pl_axis_checker: tready or tlast unknown while tvalid");

  // Payload known while offered
  if (KNOWN_DATA) begin : g_known_data
    assert property (@(posedge clk) disable iff (!rst_n) tvalid |-> !$isunknown(tdata))
    else $error("pl_axis_checker: tdata unknown while tvalid");
  end

  // Offer held until taken
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid)
  else $error("pl_axis_checker: tvalid dropped before tready");

  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
      tdata
  ) && $stable(
      tlast
  ))
  else $error("pl_axis_checker: tdata or tlast changed while stalled");

endmodule
