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

bind pl_secded_enc pl_secded_enc_checker #(
    .DATA_W(DATA_W)
) u_secded_enc_checker (
    .data (data),
    .check(check)
);

bind pl_secded_dec pl_secded_dec_checker #(
    .DATA_W(DATA_W)
) u_secded_dec_checker (
    .data         (data),
    .check        (check),
    .data_out     (data_out),
    .syndrome     (syndrome),
    .corrected    (corrected),
    .uncorrectable(uncorrectable)
);
