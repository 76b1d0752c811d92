// 8b/10b code self-test

module ldg_8b10b_test;
  import ldg_tb_8b10b_pkg::*;

  int errors = 0;

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("ERROR: %s", message);
    end
  endtask

  // Find the longest run of equal bits in a bit string
  function automatic int longest_run(input logic [2*SYMBOL_BITS-1:0] bits);
    int run;
    int best;
    run  = 1;
    best = 1;
    for (int i = 1; i < 2 * SYMBOL_BITS; i++) begin
      run  = (bits[i] == bits[i-1]) ? run + 1 : 1;
      best = (run > best) ? run : best;
    end
    return best;
  endfunction

  function automatic bit has_comma(input logic [2*SYMBOL_BITS-1:0] bits, input int positions);
    for (int i = 0; i < positions; i++) begin
      if (bits[2*SYMBOL_BITS-1-i-:7] inside {7'b0011111, 7'b1100000}) return 1'b1;
    end
    return 1'b0;
  endfunction

  initial begin
    symbol_t symbol;
    symbol_t second;
    bit rd;
    bit rd_decode;
    bit valid;
    logic [7:0] value;
    bit k;
    bit cv;
    bit disparity_error;
    int legal;
    int flips;
    int flips_detected;
    int flips_wrong;
    int k_codes;
    int pairs;

    // Check a few published code groups
    $display("checking published code groups");
    rd = 1'b0;
    check(encode(K28_5, 1'b1, rd, valid) == 10'b0011111010 && rd, "K28.5 at RD-");
    rd = 1'b1;
    check(encode(K28_5, 1'b1, rd, valid) == 10'b1100000101 && !rd, "K28.5 at RD+");
    rd = 1'b0;
    check(encode(K28_7, 1'b1, rd, valid) == 10'b0011111000, "K28.7 at RD-");
    rd = 1'b0;
    check(encode(K28_1, 1'b1, rd, valid) == 10'b0011111001, "K28.1 at RD-");
    rd = 1'b1;
    check(encode(K23_7, 1'b1, rd, valid) == 10'b0001010111, "K23.7 at RD+");
    rd = 1'b0;
    check(encode(8'h00, 1'b0, rd, valid) == 10'b1001110100 && !rd, "D.0.0 at RD-");
    rd = 1'b0;
    check(encode(8'hB5, 1'b0, rd, valid) == 10'b1010101010 && !rd, "D.21.5 at RD-");
    rd = 1'b0;
    check(encode(8'hF1, 1'b0, rd, valid) == 10'b1000110111, "D.17.7 at RD- uses A7");
    rd = 1'b1;
    check(encode(8'hEB, 1'b0, rd, valid) == 10'b1101001000, "D.11.7 at RD+ uses A7");
    rd = 1'b1;
    check(encode(8'h07, 1'b0, rd, valid) == 10'b0001110100 && !rd, "D.7.0 at RD+");
    check(!decode_conflict, "two characters share a symbol");

    // Round-trip every character at both disparities
    $display("checking round trips and symbol balance");
    k_codes = 0;
    for (int kk = 0; kk < 2; kk++) begin
      for (int v = 0; v < 256; v++) begin
        if (kk == 1 && !is_valid_k(8'(v))) continue;
        if (kk == 1) k_codes++;
        for (int start = 0; start < 2; start++) begin
          rd = start[0];
          symbol = encode(8'(v), kk[0], rd, valid);
          check(valid, $sformatf("legal character %0d/%02x refused", kk, v));
          check($countones(symbol) inside {4, 5, 6}, $sformatf("unbalanced %010b", symbol));
          check(($countones(symbol) == 5) ? rd == start[0] : rd == ($countones(symbol) > 5),
                $sformatf("disparity not followed for %010b", symbol));
          rd_decode = start[0];
          decode(symbol, rd_decode, 1'b1, value, k, cv, disparity_error);
          check(value == 8'(v) && k == kk[0] && !cv && !disparity_error && rd_decode == rd,
                $sformatf("round trip of %0d/%02x at RD%s", kk, v, (start == 1) ? "+" : "-"));
        end
      end
    end
    check(k_codes == 12, $sformatf("%0d K codes, expected 12", k_codes));
    rd = 1'b0;
    void'(encode(8'h00, 1'b1, rd, valid));
    check(!valid, "K0.0 accepted");

    // Check run length and comma placement over symbol pairs
    $display("checking run length and comma placement");
    pairs = 0;
    for (int k1 = 0; k1 < 2; k1++) begin
      for (int v1 = 0; v1 < 256; v1++) begin
        if (k1 == 1 && !is_valid_k(8'(v1))) continue;
        for (int start = 0; start < 2; start++) begin
          bit rd_first;
          rd_first = start[0];
          symbol   = encode(8'(v1), k1[0], rd_first, valid);
          check(has_comma({symbol, 10'b0}, 4) == (k1 == 1 && 8'(v1) inside {K28_1, K28_5, K28_7}),
                $sformatf("comma inside %0d/%02x", k1, v1));
          for (int v2 = 0; v2 < 256; v2++) begin
            rd = rd_first;
            second = encode(8'(v2), 1'b0, rd, valid);
            pairs++;
            check(longest_run({symbol, second}) <= 5, $sformatf(
                  "run over 5 in %0d/%02x %02x", k1, v1, v2));
            if (k1 == 0)
              check(!has_comma({symbol, second}, 14), $sformatf(
                    "comma across data %02x %02x", v1, v2));
          end
        end
      end
    end
    $display("  %0d symbol pairs checked", pairs);

    // Flip every bit of every legal symbol
    $display("checking single-bit flips");
    legal = 0;
    flips = 0;
    flips_detected = 0;
    flips_wrong = 0;
    for (int s = 0; s < SYMBOLS; s++) begin
      for (int start = 0; start < 2; start++) begin
        symbol = symbol_t'(s);
        if (!decode_valid[start][s]) continue;
        legal++;
        for (int b = 0; b < SYMBOL_BITS; b++) begin
          rd_decode = start[0];
          decode(symbol ^ symbol_t'(1 << b), rd_decode, 1'b1, value, k, cv, disparity_error);
          flips++;
          if (cv || disparity_error) flips_detected++;
          else if (value != decode_value[s] || k != decode_k[s]) flips_wrong++;
          else check(1'b0, $sformatf("flip of bit %0d in %010b not seen", b, symbol));
        end
      end
    end
    $display("  %0d legal symbols by disparity, %0d flips", legal, flips);
    $display("  detected %0d (%0.3f), decoded as another character %0d (%0.3f)", flips_detected,
             real'(flips_detected) / flips, flips_wrong, real'(flips_wrong) / flips);
    check(flips_detected + flips_wrong == flips, "flip outcomes do not add up");
    check(flips_detected > flips / 2, "fewer than half of the flips detected");

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
      $fatal(1, "8b/10b self-test failed");
    end
    $finish;
  end

endmodule
