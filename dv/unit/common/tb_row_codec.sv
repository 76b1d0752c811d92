// Row SECDED codec unit test

module tb_row_codec #(
    parameter int WORDS = 4,
    parameter int WORD_BITS = 32,
    parameter int SIDEBAND_BITS = 8,
    parameter int ROWS = 200
);

  // Independent copy of the width rule
  function automatic int code_width(int data_bits);
    int check = 1;
    while ((1 << check) < data_bits + check + 1) check++;
    return data_bits + check + 1;
  endfunction

  localparam int WORD_CODE_BITS = code_width(WORD_BITS);
  localparam int SIDEBAND_CODE_BITS = (SIDEBAND_BITS > 0) ? code_width(SIDEBAND_BITS) : 0;
  localparam int CODE_BITS = WORDS * WORD_CODE_BITS + SIDEBAND_CODE_BITS;
  localparam int SIDEBAND_PORT_BITS = (SIDEBAND_BITS > 0) ? SIDEBAND_BITS : 1;
  localparam int CODEWORDS = WORDS + ((SIDEBAND_BITS > 0) ? 1 : 0);

  typedef logic [63:0] wide_t;

  logic [WORDS-1:0][WORD_BITS-1:0] words_in;
  logic [SIDEBAND_PORT_BITS-1:0] sideband_in;
  logic [CODE_BITS-1:0] code_out;
  logic [CODE_BITS-1:0] code_in;
  logic [WORDS-1:0][WORD_BITS-1:0] words_out;
  logic [SIDEBAND_PORT_BITS-1:0] sideband_out;
  logic [WORDS-1:0] word_fail;
  logic sideband_fail;
  logic corrected;
  logic row_fail;

  ldg_row_enc #(
      .WORDS(WORDS),
      .WORD_BITS(WORD_BITS),
      .SIDEBAND_BITS(SIDEBAND_BITS)
  ) u_enc (
      .i_words   (words_in),
      .i_sideband(sideband_in),
      .o_code    (code_out)
  );

  ldg_row_dec #(
      .WORDS(WORDS),
      .WORD_BITS(WORD_BITS),
      .SIDEBAND_BITS(SIDEBAND_BITS)
  ) u_dec (
      .i_code         (code_in),
      .o_words        (words_out),
      .o_sideband     (sideband_out),
      .o_word_fail    (word_fail),
      .o_sideband_fail(sideband_fail),
      .o_corrected    (corrected),
      .o_fail         (row_fail)
  );

  int checks;

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  // Reference Hamming encoder with overall parity at bit 0
  function automatic wide_t reference_encode(wide_t data, int data_bits);
    wide_t code = '0;
    int code_bits = code_width(data_bits);
    int position = 1;
    int index_xor = 0;
    for (int d = 0; d < data_bits; d++) begin
      while ((position & (position - 1)) == 0) position++;
      code[position] = data[d];
      if (data[d]) index_xor ^= position;
      position++;
    end
    for (int c = 0; (1 << c) < code_bits; c++) begin
      code[1<<c] = index_xor[c];
    end
    code[0] = ^(code >> 1);
    return code;
  endfunction

  // Lowest bit and width of a codeword in the row
  function automatic int codeword_base(int index);
    return index * WORD_CODE_BITS;
  endfunction

  function automatic int codeword_bits(int index);
    return (index < WORDS) ? WORD_CODE_BITS : SIDEBAND_CODE_BITS;
  endfunction

  // One codeword of a row
  function automatic wide_t codeword(logic [CODE_BITS-1:0] code, int index);
    return wide_t'(code >> codeword_base(index)) & ((wide_t'(1) << codeword_bits(index)) - 1);
  endfunction

  // Flip one bit of a codeword
  function automatic logic [CODE_BITS-1:0] flip(logic [CODE_BITS-1:0] code, int index,
                                                int bit_index);
    code[codeword_base(index)+bit_index] = !code[codeword_base(index)+bit_index];
    return code;
  endfunction

  // Check the decoder against the row sent and the expected flags
  task automatic check_row(logic [CODE_BITS-1:0] code, logic [CODEWORDS-1:0] damaged,
                           logic [CODEWORDS-1:0] broken, string what);
    logic expect_fail;
    logic [WORDS-1:0] expect_word_fail;
    logic expect_sideband_fail;
    code_in = code;
    #1;
    checks++;
    expect_word_fail = broken[WORDS-1:0];
    expect_sideband_fail = (SIDEBAND_BITS > 0) ? broken[CODEWORDS-1] : 1'b0;
    expect_fail = |broken;
    if (word_fail !== expect_word_fail || sideband_fail !== expect_sideband_fail) begin
      fail($sformatf(
           "%s: word fail %b sideband fail %b, expected %b %b",
           what,
           word_fail,
           sideband_fail,
           expect_word_fail,
           expect_sideband_fail
           ));
    end
    if (row_fail !== expect_fail || corrected !== (!expect_fail && (damaged != '0))) begin
      fail($sformatf(
           "%s: fail %b corrected %b with damaged %b broken %b",
           what,
           row_fail,
           corrected,
           damaged,
           broken
           ));
    end
    for (int w = 0; w < WORDS; w++) begin
      if (!broken[w] && words_out[w] !== words_in[w]) begin
        fail($sformatf("%s: word %0d decoded %h, sent %h", what, w, words_out[w], words_in[w]));
      end
    end
    if (SIDEBAND_BITS > 0 && !expect_sideband_fail && sideband_out !== sideband_in) begin
      fail($sformatf("%s: sideband decoded %h, sent %h", what, sideband_out, sideband_in));
    end
    if (SIDEBAND_BITS == 0 && sideband_out !== '0) begin
      fail($sformatf("%s: sideband %h with no sideband built", what, sideband_out));
    end
  endtask

  // Encode a random row, compare its layout, then damage it
  task automatic check_random_row();
    logic [CODE_BITS-1:0] code;
    logic [CODE_BITS-1:0] damaged_code;
    logic [CODEWORDS-1:0] damaged;
    logic [CODEWORDS-1:0] broken;
    int first;
    int second;

    for (int w = 0; w < WORDS; w++) begin
      words_in[w] = WORD_BITS'({$urandom, $urandom});
    end
    sideband_in = SIDEBAND_PORT_BITS'($urandom);
    #1;
    code = code_out;
    for (int w = 0; w < WORDS; w++) begin
      if (codeword(code, w) !== reference_encode(wide_t'(words_in[w]), WORD_BITS)) begin
        fail($sformatf("word %0d encoded as %h", w, codeword(code, w)));
      end
    end
    if (SIDEBAND_BITS > 0) begin
      if (codeword(code, WORDS) !== reference_encode(wide_t'(sideband_in), SIDEBAND_BITS)) begin
        fail($sformatf("sideband encoded as %h", codeword(code, WORDS)));
      end
    end
    check_row(code, '0, '0, "clean");

    // Correct one error in any set of codewords
    damaged = CODEWORDS'({$urandom, $urandom});
    damaged_code = code;
    for (int c = 0; c < CODEWORDS; c++) begin
      if (damaged[c]) begin
        damaged_code = flip(damaged_code, c, $urandom_range(codeword_bits(c) - 1));
      end
    end
    check_row(damaged_code, damaged, '0, "singles");

    // Flag two errors in one codeword beside singles elsewhere
    broken = '0;
    broken[$urandom_range(CODEWORDS-1)] = 1'b1;
    damaged = CODEWORDS'({$urandom, $urandom}) | broken;
    damaged_code = code;
    for (int c = 0; c < CODEWORDS; c++) begin
      if (broken[c]) begin
        first = $urandom_range(codeword_bits(c) - 1);
        second = (first + 1 + $urandom_range(codeword_bits(c) - 2)) % codeword_bits(c);
        damaged_code = flip(flip(damaged_code, c, first), c, second);
      end else if (damaged[c]) begin
        damaged_code = flip(damaged_code, c, $urandom_range(codeword_bits(c) - 1));
      end
    end
    check_row(damaged_code, damaged, broken, "double");
  endtask

  initial begin
    static int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("row codec: WORDS=%0d WORD_BITS=%0d SIDEBAND_BITS=%0d CODE_BITS=%0d seed=%0d", WORDS,
             WORD_BITS, SIDEBAND_BITS, CODE_BITS, seed);
    if ($bits(code_out) != CODE_BITS) fail("row code width differs from the reference");

    for (int r = 0; r < ROWS; r++) begin
      check_random_row();
      if (r % 50 == 49) $display("row codec: %0d rows, %0d checks", r + 1, checks);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
