// SECDED codec bench for one data width

module pl_secded_bench #(
    parameter int unsigned DATA_W       = 23,
    parameter int unsigned SEED         = 1,
    parameter int unsigned WORDS        = 48,
    parameter int unsigned ALL_PAIRS    = 2,
    parameter int unsigned RANDOM_PAIRS = 1000
) (
    input  logic start,
    output logic done,
    output int   passed,
    output int   failed
);

  localparam int unsigned CHECK_W = pl_secded_pkg::check_width(DATA_W);
  localparam int unsigned CODE_W = DATA_W + CHECK_W;

  typedef logic [CODE_W-1:0] code_t;

  logic [ DATA_W-1:0] enc_data;
  logic [CHECK_W-1:0] enc_check;
  logic [ DATA_W-1:0] dec_data;
  logic [CHECK_W-1:0] dec_check;
  logic [ DATA_W-1:0] dec_data_out;
  logic [CHECK_W-1:0] dec_syndrome;
  logic               dec_corrected;
  logic               dec_uncorrectable;

  int                 errors;
  int                 clean_words;
  int                 single_flips;
  int                 double_flips;
  int                 syndromes;

  pl_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data (enc_data),
      .check(enc_check)
  );

  pl_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .data         (dec_data),
      .check        (dec_check),
      .data_out     (dec_data_out),
      .syndrome     (dec_syndrome),
      .corrected    (dec_corrected),
      .uncorrectable(dec_uncorrectable)
  );

  // Column of one codeword bit from the table, check bits last
  function automatic logic [CHECK_W-1:0] code_column(input int unsigned index);
    if (index < DATA_W) begin
      return CHECK_W'(pl_secded_pkg::column(DATA_W, index));
    end
    return CHECK_W'(1) << (index - DATA_W);
  endfunction

  function automatic logic [DATA_W-1:0] random_data();
    logic [(DATA_W+31)/32*32-1:0] value;
    for (int unsigned base = 0; base < DATA_W; base += 32) begin
      value[base+:32] = $urandom;
    end
    return DATA_W'(value);
  endfunction

  task automatic report(string name, string text);
    if (errors < 8) begin
      $display("pl_secded[%0d] %s: %s", DATA_W, name, text);
    end
    errors++;
  endtask

  // The table must be a Hsiao code: distinct odd-weight columns of weight 3 or more
  task automatic check_table();
    for (int unsigned index = 0; index < DATA_W; index++) begin
      logic [CHECK_W-1:0] column = code_column(index);
      if ($countones(column) < 3 || $countones(column) % 2 == 0) begin
        report("table", $sformatf("data bit %0d has column %b", index, column));
      end
      if (pl_secded_pkg::column(DATA_W, index) >> CHECK_W != '0) begin
        report("table", $sformatf("data bit %0d has a column wider than %0d bits", index, CHECK_W));
      end
      for (int unsigned other = 0; other < index; other++) begin
        if (code_column(other) == column) begin
          report("table", $sformatf("data bits %0d and %0d share column %b", other, index, column));
        end
      end
    end
  endtask

  // Encode data and return the codeword
  task automatic encode(input logic [DATA_W-1:0] data, output code_t code);
    enc_data = data;
    #1;
    code = {enc_check, enc_data};
  endtask

  task automatic decode(input code_t code);
    {dec_check, dec_data} = code;
    #1;
  endtask

  // A clean codeword decodes to its data with no flag
  task automatic check_clean(input logic [DATA_W-1:0] data, input code_t code);
    decode(code);
    if (dec_data_out !== data || dec_syndrome !== '0 || dec_corrected !== 1'b0 ||
        dec_uncorrectable !== 1'b0) begin
      report("clean", $sformatf(
             "data %h: out %h syndrome %b corrected %b uncorrectable %b",
             data,
             dec_data_out,
             dec_syndrome,
             dec_corrected,
             dec_uncorrectable
             ));
    end
    clean_words++;
  endtask

  // Flip each codeword bit in turn
  task automatic check_single_flips(input logic [DATA_W-1:0] data, input code_t code);
    for (int unsigned position = 0; position < CODE_W; position++) begin
      logic [CHECK_W-1:0] expected_syndrome = code_column(position);
      decode(code ^ (code_t'(1) << position));
      if (dec_data_out !== data || dec_syndrome !== expected_syndrome || dec_corrected !== 1'b1 ||
          dec_uncorrectable !== 1'b0) begin
        report("single", $sformatf(
               "data %h bit %0d: out %h syndrome %b corrected %b uncorrectable %b",
               data,
               position,
               dec_data_out,
               dec_syndrome,
               dec_corrected,
               dec_uncorrectable
               ));
      end
      single_flips++;
    end
  endtask

  task automatic check_double_flip(input logic [DATA_W-1:0] data, input code_t code,
                                   input int unsigned first, input int unsigned second);
    logic [CHECK_W-1:0] expected_syndrome = code_column(first) ^ code_column(second);
    decode(code ^ (code_t'(1) << first) ^ (code_t'(1) << second));
    if (dec_corrected !== 1'b0 || dec_uncorrectable !== 1'b1 ||
        dec_syndrome !== expected_syndrome) begin
      report("double", $sformatf(
             "data %h bits %0d and %0d: syndrome %b corrected %b uncorrectable %b",
             data,
             first,
             second,
             dec_syndrome,
             dec_corrected,
             dec_uncorrectable
             ));
    end
    double_flips++;
  endtask

  // Every pair of codeword bits, or a random sample of distinct pairs
  task automatic check_double_flips(input logic [DATA_W-1:0] data, input code_t code,
                                    input bit every_pair);
    if (every_pair) begin
      for (int unsigned first = 1; first < CODE_W; first++) begin
        for (int unsigned second = 0; second < first; second++) begin
          check_double_flip(data, code, first, second);
        end
      end
    end else begin
      for (int unsigned pair = 0; pair < RANDOM_PAIRS; pair++) begin
        int unsigned first = $urandom_range(CODE_W - 1);
        int unsigned second = $urandom_range(CODE_W - 2);
        if (second >= first) begin
          second++;
        end
        check_double_flip(data, code, first, second);
      end
    end
  endtask

  // Every syndrome, from zero data with the syndrome as check bits
  task automatic check_syndromes();
    for (int unsigned value = 0; value < 2 ** CHECK_W; value++) begin
      logic [DATA_W-1:0] expected_out = data_with_flip(CHECK_W'(value));
      logic is_column = 1'b0;
      for (int unsigned position = 0; position < CODE_W; position++) begin
        is_column |= code_column(position) == CHECK_W'(value);
      end
      decode({CHECK_W'(value), DATA_W'(0)});
      if (dec_syndrome !== CHECK_W'(value) || dec_data_out !== expected_out ||
          dec_corrected !== is_column || dec_uncorrectable !== (value != 0 && !is_column)) begin
        report("syndrome", $sformatf(
               "%b: out %h corrected %b uncorrectable %b",
               CHECK_W'(value),
               dec_data_out,
               dec_corrected,
               dec_uncorrectable
               ));
      end
      syndromes++;
    end
  endtask

  // Zero data with the data bit of a column set, if the syndrome names one
  function automatic logic [DATA_W-1:0] data_with_flip(input logic [CHECK_W-1:0] syndrome);
    logic [DATA_W-1:0] value = '0;
    for (int unsigned index = 0; index < DATA_W; index++) begin
      value[index] = code_column(index) == syndrome;
    end
    return value;
  endfunction

  // Check the encoder against the sum of the columns of the set data bits
  task automatic check_encoder(input logic [DATA_W-1:0] data, input code_t code);
    logic [CHECK_W-1:0] expected = '0;
    for (int unsigned index = 0; index < DATA_W; index++) begin
      if (data[index]) begin
        expected ^= code_column(index);
      end
    end
    if (code[CODE_W-1:DATA_W] !== expected || code[DATA_W-1:0] !== data) begin
      report("encode", $sformatf(
             "data %h: check %b, expected %b", data, code[CODE_W-1:DATA_W], expected));
    end
  endtask

  task automatic check_word(input logic [DATA_W-1:0] data, input bit every_pair);
    code_t code;
    encode(data, code);
    check_encoder(data, code);
    check_clean(data, code);
    check_single_flips(data, code);
    check_double_flips(data, code, every_pair);
  endtask

  // Count a phase as passed when it added no error
  task automatic end_phase(string name, int errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("pl_secded[%0d] %s: passed", DATA_W, name);
    end else begin
      failed++;
      $display("pl_secded[%0d] %s: FAILED, %0d errors", DATA_W, name, errors - errors_before);
    end
  endtask

  initial begin
    int errors_before;
    done = 1'b0;
    passed = 0;
    failed = 0;
    errors = 0;
    clean_words = 0;
    single_flips = 0;
    double_flips = 0;
    syndromes = 0;
    enc_data = '0;
    dec_data = '0;
    dec_check = '0;
    void'($urandom(SEED));
    wait (start);

    // Check the table
    errors_before = errors;
    check_table();
    end_phase("column table", errors_before);

    // Check the zero word with every pair of flips
    errors_before = errors;
    check_word('0, 1'b1);
    if (enc_check !== '0) begin
      report("zero", $sformatf("zero data encodes to check bits %b", enc_check));
    end
    end_phase("zero data", errors_before);

    // Check the all-ones word and random words, the first ones with every pair of flips
    errors_before = errors;
    check_word('1, 1'b0);
    for (int unsigned word = 0; word < WORDS; word++) begin
      check_word(random_data(), word < ALL_PAIRS);
    end
    end_phase("random data", errors_before);

    // Check every syndrome
    errors_before = errors;
    check_syndromes();
    end_phase("syndromes", errors_before);

    $display(
        "pl_secded[%0d]: %0d check bits, %0d words, %0d single and %0d double flips, %0d syndromes",
        DATA_W, CHECK_W, clean_words, single_flips, double_flips, syndromes);
    done = 1'b1;
  end

endmodule
