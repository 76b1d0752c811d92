// SECDED unit test

module tb_secded #(
    parameter int DATA_BITS = 32,
    parameter int RANDOM_WORDS = 64
);

  // Independent copy of the width rule
  function automatic int code_width(int data_bits);
    int check = 1;
    while ((1 << check) < data_bits + check + 1) check++;
    return data_bits + check + 1;
  endfunction

  localparam int CODE_BITS = code_width(DATA_BITS);
  localparam int LAST_POSITION = CODE_BITS - 1;

  typedef logic [DATA_BITS-1:0] data_t;
  typedef logic [CODE_BITS-1:0] code_t;

  typedef enum {
    CLEAN,
    CORRECTED,
    UNCORRECTABLE
  } outcome_e;

  data_t data_in;
  code_t code_out;
  code_t code_in;
  data_t data_out;
  logic  corrected;
  logic  uncorrectable;

  ldg_secded_enc #(
      .DATA_BITS(DATA_BITS)
  ) u_enc (
      .i_data(data_in),
      .o_code(code_out)
  );

  ldg_secded_dec #(
      .DATA_BITS(DATA_BITS)
  ) u_dec (
      .i_code         (code_in),
      .o_data         (data_out),
      .o_corrected    (corrected),
      .o_uncorrectable(uncorrectable)
  );

  int checks;

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  // Reference encoder: place data, then choose check bits so that the XOR of
  // the indices of all ones is zero
  function automatic code_t reference_encode(data_t data);
    code_t code = '0;
    int position = 1;
    int index_xor = 0;
    for (int d = 0; d < DATA_BITS; d++) begin
      while ((position & (position - 1)) == 0) position++;
      code[position] = data[d];
      if (data[d]) index_xor ^= position;
      position++;
    end
    for (int c = 0; (1 << c) <= LAST_POSITION; c++) begin
      code[1<<c] = index_xor[c];
    end
    code[0] = ^code[LAST_POSITION:1];
    return code;
  endfunction

  // Reference decoder outcome and data
  function automatic outcome_e reference_decode(code_t code, output data_t data);
    int syndrome = 0;
    logic parity = ^code;
    outcome_e outcome;
    int position = 1;
    for (int p = 1; p <= LAST_POSITION; p++) begin
      if (code[p]) syndrome ^= p;
    end
    if (syndrome == 0 && !parity) outcome = CLEAN;
    else if (syndrome == 0) outcome = CORRECTED;
    else if (parity && syndrome <= LAST_POSITION) begin
      outcome = CORRECTED;
      code[syndrome] = !code[syndrome];
    end else outcome = UNCORRECTABLE;
    for (int d = 0; d < DATA_BITS; d++) begin
      while ((position & (position - 1)) == 0) position++;
      data[d] = code[position];
      position++;
    end
    return outcome;
  endfunction

  // Apply a code word and compare with the reference
  task automatic check_decode(code_t code, data_t sent, string what);
    data_t expected_data;
    outcome_e expected;
    expected = reference_decode(code, expected_data);
    code_in  = code;
    #1;
    checks++;
    if (corrected !== (expected == CORRECTED) || uncorrectable !== (expected == UNCORRECTABLE)) begin
      fail($sformatf(
           "%s: code %h flags corrected=%b uncorrectable=%b, expected %s",
           what,
           code,
           corrected,
           uncorrectable,
           expected.name()
           ));
    end
    if (expected != UNCORRECTABLE && data_out !== expected_data) begin
      fail($sformatf("%s: code %h decoded %h, expected %h", what, code, data_out, expected_data));
    end
    if (expected != UNCORRECTABLE && what != "triple" && data_out !== sent) begin
      fail($sformatf("%s: code %h decoded %h, sent %h", what, code, data_out, sent));
    end
  endtask

  // Check one data word with every single and double error
  task automatic check_word(data_t data);
    code_t code;
    data_in = data;
    #1;
    code = reference_encode(data);
    if (code_out !== code) begin
      fail($sformatf("encoder gave %h for %h, expected %h", code_out, data, code));
    end
    check_decode(code, data, "clean");
    if (corrected || uncorrectable) fail("clean word flagged");
    for (int i = 0; i < CODE_BITS; i++) begin
      automatic code_t single = code;
      single[i] = !single[i];
      check_decode(single, data, "single");
      if (!corrected) fail($sformatf("single error at bit %0d not corrected", i));
      for (int j = i + 1; j < CODE_BITS; j++) begin
        automatic code_t double = single;
        double[j] = !double[j];
        check_decode(double, data, "double");
        if (!uncorrectable) fail($sformatf("double error at bits %0d and %0d not flagged", i, j));
      end
    end
    // Triple errors only have to match the reference
    for (int k = 0; k < 8; k++) begin
      automatic code_t triple = code;
      automatic int first = $urandom_range(CODE_BITS - 1);
      automatic int second = (first + 1 + $urandom_range(CODE_BITS - 2)) % CODE_BITS;
      int third;
      do third = $urandom_range(CODE_BITS - 1); while (third == first || third == second);
      triple[first]  = !triple[first];
      triple[second] = !triple[second];
      triple[third]  = !triple[third];
      check_decode(triple, data, "triple");
    end
  endtask

  initial begin
    int seed = 1;
    int words;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("secded: DATA_BITS=%0d CODE_BITS=%0d seed=%0d", DATA_BITS, CODE_BITS, seed);
    if ($bits(code_out) != CODE_BITS) fail("code width differs from the reference");

    // Walk every word when small, random words otherwise
    if (DATA_BITS <= 10) begin
      words = 1 << DATA_BITS;
      for (int w = 0; w < words; w++) check_word(data_t'(w));
    end else begin
      words = RANDOM_WORDS + 2;
      check_word('0);
      check_word('1);
      for (int w = 0; w < RANDOM_WORDS; w++) begin
        check_word(data_t'({$urandom, $urandom}));
        if (w % 16 == 15) $display("secded: %0d words, %0d checks", w + 3, checks);
      end
    end
    $display("secded: %0d words, %0d checks", words, checks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
