// SECDED proof properties in simulation

module pl_secded_formal_tb;

  logic       start = 1'b0;
  logic [2:0] done;

  pl_secded_formal_bench #(
      .DATA_W(247)
  ) u_slot (
      .start(start),
      .done (done[0])
  );

  pl_secded_formal_bench #(
      .DATA_W(218)
  ) u_entry (
      .start(start),
      .done (done[1])
  );

  pl_secded_formal_bench #(
      .DATA_W(23)
  ) u_free (
      .start(start),
      .done (done[2])
  );

  initial begin
    #1;
    start = 1'b1;
    wait (&done);
    $display("pl_secded_formal_tb: done");
    $finish;
  end

endmodule
