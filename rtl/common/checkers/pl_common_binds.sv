// Common block checker binds

bind pl_fifo pl_fifo_checker #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_fifo_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .empty(empty),
    .full (full),
    .count(count)
);

// The input side is not bound because some users retract in_valid on purpose.
bind pl_skid pl_axis_checker #(
    .DATA_W    (WIDTH),
    .KNOWN_DATA(1'b0)
) u_out_checker (
    .clk   (clk),
    .rst_n (rst_n),
    .tvalid(out_valid),
    .tready(out_ready),
    .tdata (out_data),
    .tlast (1'b0)
);
