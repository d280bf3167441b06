// SECDED timing wrappers in a write-read loop

module pl_secded_timing_bench #(
    parameter int unsigned DATA_W = 247,
    parameter int unsigned SEED   = 1,
    parameter int unsigned CYCLES = 2000
) (
    input  logic start,
    output logic done,
    output int   passed,
    output int   failed
);

  localparam int unsigned CHECK_W = pl_secded_pkg::check_width(DATA_W);
  localparam int unsigned CODE_W = DATA_W + CHECK_W;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [CODE_W-1:0] flips;
  } sent_t;

  logic                clk;
  logic                rst_n;
  logic                write_valid;
  logic  [ DATA_W-1:0] write_data;
  logic                encode_valid;
  logic  [ DATA_W-1:0] encode_data;
  logic  [CHECK_W-1:0] encode_check;
  logic  [ CODE_W-1:0] flips;
  logic  [ CODE_W-1:0] flips_q;
  logic  [ CODE_W-1:0] flips_qq;
  logic  [ CODE_W-1:0] received;
  logic                decode_valid;
  logic  [ DATA_W-1:0] decode_data;
  logic  [CHECK_W-1:0] decode_syndrome;
  logic                decode_corrected;
  logic                decode_uncorrectable;

  sent_t               sent                 [$];
  int                  errors;
  int                  decoded;

  pl_secded_enc_timing #(
      .DATA_W(DATA_W)
  ) u_enc (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_valid (write_valid),
      .write_data  (write_data),
      .encode_valid(encode_valid),
      .encode_data (encode_data),
      .encode_check(encode_check)
  );

  assign received = {encode_check, encode_data} ^ flips_qq;

  pl_secded_dec_timing #(
      .DATA_W(DATA_W)
  ) u_dec (
      .clk                 (clk),
      .rst_n               (rst_n),
      .read_valid          (encode_valid),
      .read_data           (received[DATA_W-1:0]),
      .read_check          (received[CODE_W-1:DATA_W]),
      .decode_valid        (decode_valid),
      .decode_data         (decode_data),
      .decode_syndrome     (decode_syndrome),
      .decode_corrected    (decode_corrected),
      .decode_uncorrectable(decode_uncorrectable)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  function automatic logic [DATA_W-1:0] random_data();
    logic [(DATA_W+31)/32*32-1:0] value;
    for (int unsigned base = 0; base < DATA_W; base += 32) begin
      value[base+:32] = $urandom;
    end
    return DATA_W'(value);
  endfunction

  // Flip no bit, one bit or two bits of the codeword between the wrappers
  function automatic logic [CODE_W-1:0] random_flips();
    logic [CODE_W-1:0] value = '0;
    for (int unsigned flip = $urandom_range(2); flip > 0; flip--) begin
      int unsigned position = $urandom_range(CODE_W - 1);
      while (value[position]) begin
        position = $urandom_range(CODE_W - 1);
      end
      value[position] = 1'b1;
    end
    return value;
  endfunction

  // Delay the flips by the encoder's two registers
  always_ff @(posedge clk) begin
    flips_q  <= flips;
    flips_qq <= flips_q;
  end

  // Compare each decoded word with the word sent and its flips
  always @(posedge clk) begin
    if (rst_n && decode_valid) begin
      sent_t expected;
      int    count;
      if (sent.size() == 0) begin
        $display("pl_secded_timing[%0d]: decode without a write", DATA_W);
        errors++;
      end else begin
        expected = sent.pop_front();
        count = $countones(expected.flips);
        if ((count < 2 && decode_data !== expected.data) ||
            decode_corrected !== (count == 1) || decode_uncorrectable !== (count == 2)) begin
          if (errors < 8) begin
            $display(
                "pl_secded_timing[%0d]: %0d flips, data %h for %h, corrected %b uncorrectable %b",
                DATA_W, count, decode_data, expected.data, decode_corrected, decode_uncorrectable);
          end
          errors++;
        end
        decoded++;
      end
    end
  end

  initial begin
    done = 1'b0;
    passed = 0;
    failed = 0;
    errors = 0;
    decoded = 0;
    rst_n = 1'b0;
    write_valid = 1'b0;
    write_data = '0;
    flips = '0;
    void'($urandom(SEED));
    wait (start);

    // Write a word in most cycles, flipping bits on the way to the decoder
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      write_valid = $urandom_range(3) != 0;
      write_data  = random_data();
      flips       = write_valid ? random_flips() : '0;
      if (write_valid) begin
        sent.push_back('{data: write_data, flips: flips});
      end
    end
    @(negedge clk);
    write_valid = 1'b0;
    repeat (6) @(posedge clk);

    if (sent.size() != 0 || decoded == 0) begin
      $display("pl_secded_timing[%0d]: %0d words decoded, %0d left over", DATA_W, decoded,
               sent.size());
      errors++;
    end
    if (errors == 0) begin
      passed = 1;
      $display("pl_secded_timing[%0d]: %0d words through both wrappers: passed", DATA_W, decoded);
    end else begin
      failed = 1;
      $display("pl_secded_timing[%0d]: FAILED, %0d errors", DATA_W, errors);
    end
    done = 1'b1;
  end

endmodule
