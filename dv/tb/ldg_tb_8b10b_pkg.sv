// 8b/10b line code

package ldg_tb_8b10b_pkg;

  localparam int SYMBOL_BITS = 10;
  localparam int BYTE_BITS = 8;
  localparam int WORD_BYTES = 4;
  localparam int WORD_BITS = BYTE_BITS * WORD_BYTES;
  localparam int LINE_BITS = SYMBOL_BITS * WORD_BYTES;
  localparam int SYMBOLS = 1 << SYMBOL_BITS;

  typedef logic [SYMBOL_BITS-1:0] symbol_t;

  // Symbol bit 9 is a, the first bit on the line, and bit 0 is j.

  // K characters
  localparam logic [7:0] K28_0 = 8'h1C;
  localparam logic [7:0] K28_1 = 8'h3C;
  localparam logic [7:0] K28_2 = 8'h5C;
  localparam logic [7:0] K28_3 = 8'h7C;
  localparam logic [7:0] K28_4 = 8'h9C;
  localparam logic [7:0] K28_5 = 8'hBC;
  localparam logic [7:0] K28_6 = 8'hDC;
  localparam logic [7:0] K28_7 = 8'hFC;
  localparam logic [7:0] K23_7 = 8'hF7;
  localparam logic [7:0] K27_7 = 8'hFB;
  localparam logic [7:0] K29_7 = 8'hFD;
  localparam logic [7:0] K30_7 = 8'hFE;

  // Link word codes in byte 0
  localparam logic [7:0] CODE_IDLE = K28_5;
  localparam logic [7:0] CODE_ALIGN = K28_1;
  localparam logic [7:0] CODE_SOF = K27_7;
  localparam logic [7:0] CODE_END = K29_7;
  localparam logic [7:0] CODE_ACK = K28_0;
  localparam logic [7:0] CODE_NACK = K28_2;
  localparam logic [7:0] CODE_FCT = K28_3;
  localparam logic [7:0] CODE_LSET = K28_4;
  localparam logic [7:0] CODE_LSET_ROLE = K28_6;
  localparam logic [7:0] CODE_LSET_DIR = K23_7;
  localparam logic [7:0] CODE_LSET_INTERVAL = K30_7;
  localparam logic [WORD_BITS-1:0] IDLE_WORD = 32'h0000_00BC;
  localparam logic [WORD_BYTES-1:0] CONTROL_K = 4'b0001;

  typedef enum int {
    KIND_ANY,
    KIND_IDLE,
    KIND_INIT,
    KIND_ALIGN,
    KIND_SOF,
    KIND_END,
    KIND_ACK,
    KIND_NACK,
    KIND_FCT,
    KIND_LSET,
    KIND_LSET_ROLE,
    KIND_LSET_DIR,
    KIND_LSET_INTERVAL,
    KIND_DATA,
    KIND_OTHER
  } word_kind_e;

  typedef struct {
    longint unsigned words_sent;
    longint unsigned invalid_k_sent;
    longint unsigned words_flipped;
    longint unsigned flipped_detected;
    longint unsigned flipped_silent;
    longint unsigned flipped_masked;
    longint unsigned words_burst;
    longint unsigned silent_planted;
    longint unsigned forced_lock_losses;
    longint unsigned locks_acquired;
    longint unsigned align_dropped;
    longint unsigned align_repeated;
    longint unsigned cv_bytes;
    longint unsigned stuck_cycles;
  } phy_stats_t;

  // Name a sent word by its kind. The pure code functions here are kept out of
  // line, because inlined into every lane model they doubled the C++ of a build.
  function automatic word_kind_e classify_word(input logic [WORD_BITS-1:0] data,
                                               input logic [WORD_BYTES-1:0] k);
    /*verilator no_inline_task*/
    if (k == '0) return KIND_DATA;
    if (k != CONTROL_K) return KIND_OTHER;
    case (data[7:0])
      CODE_IDLE: begin
        if ((data & ~32'h0000_0800) == IDLE_WORD) return KIND_IDLE;
        if (data[9:8] != 2'b00) return KIND_INIT;
        return KIND_OTHER;
      end
      CODE_ALIGN: return KIND_ALIGN;
      CODE_SOF: return KIND_SOF;
      CODE_END: return KIND_END;
      CODE_ACK: return KIND_ACK;
      CODE_NACK: return KIND_NACK;
      CODE_FCT: return KIND_FCT;
      CODE_LSET: return KIND_LSET;
      CODE_LSET_ROLE: return KIND_LSET_ROLE;
      CODE_LSET_DIR: return KIND_LSET_DIR;
      CODE_LSET_INTERVAL: return KIND_LSET_INTERVAL;
      default: return KIND_OTHER;
    endcase
  endfunction

  function automatic bit is_valid_k(input logic [7:0] value);
    /*verilator no_inline_task*/
    if (value[4:0] == 5'd28) return 1'b1;
    return value inside {K23_7, K27_7, K29_7, K30_7};
  endfunction

  // Give the 5b/6b code abcdei for negative running disparity
  function automatic logic [5:0] code6_negative(input logic [4:0] x, input bit k);
    /*verilator no_inline_task*/
    if (k && x == 5'd28) return 6'b001111;
    case (x)
      5'd0: return 6'b100111;
      5'd1: return 6'b011101;
      5'd2: return 6'b101101;
      5'd3: return 6'b110001;
      5'd4: return 6'b110101;
      5'd5: return 6'b101001;
      5'd6: return 6'b011001;
      5'd7: return 6'b111000;
      5'd8: return 6'b111001;
      5'd9: return 6'b100101;
      5'd10: return 6'b010101;
      5'd11: return 6'b110100;
      5'd12: return 6'b001101;
      5'd13: return 6'b101100;
      5'd14: return 6'b011100;
      5'd15: return 6'b010111;
      5'd16: return 6'b011011;
      5'd17: return 6'b100011;
      5'd18: return 6'b010011;
      5'd19: return 6'b110010;
      5'd20: return 6'b001011;
      5'd21: return 6'b101010;
      5'd22: return 6'b011010;
      5'd23: return 6'b111010;
      5'd24: return 6'b110011;
      5'd25: return 6'b100110;
      5'd26: return 6'b010110;
      5'd27: return 6'b110110;
      5'd28: return 6'b001110;
      5'd29: return 6'b101110;
      5'd30: return 6'b011110;
      default: return 6'b101011;
    endcase
  endfunction

  // Give the 3b/4b code fghj for negative running disparity
  function automatic logic [3:0] code4_negative(input logic [2:0] y, input logic [4:0] x,
                                                input bit k);
    /*verilator no_inline_task*/
    if (k) begin
      case (y)
        3'd0: return 4'b1011;
        3'd1: return 4'b0110;
        3'd2: return 4'b1010;
        3'd3: return 4'b1100;
        3'd4: return 4'b1101;
        3'd5: return 4'b0101;
        3'd6: return 4'b1001;
        default: return 4'b0111;
      endcase
    end
    case (y)
      3'd0: return 4'b1011;
      3'd1: return 4'b1001;
      3'd2: return 4'b0101;
      3'd3: return 4'b1100;
      3'd4: return 4'b1101;
      3'd5: return 4'b1010;
      3'd6: return 4'b0110;
      default: return (x inside {5'd17, 5'd18, 5'd20}) ? 4'b0111 : 4'b1110;
    endcase
  endfunction

  // Use the alternate D.x.A7 at positive disparity
  function automatic logic [3:0] code4_positive(input logic [2:0] y, input logic [4:0] x,
                                                input bit k);
    /*verilator no_inline_task*/
    logic [3:0] code;
    if (k) return ~code4_negative(y, x, k);
    if (y == 3'd7) return (x inside {5'd11, 5'd13, 5'd14}) ? 4'b1000 : 4'b0001;
    code = code4_negative(y, x, k);
    if ($countones(code) != 2 || y == 3'd3) code = ~code;
    return code;
  endfunction

  // Follow running disparity through one symbol
  function automatic bit symbol_disparity(input symbol_t symbol, input bit rd);
    /*verilator no_inline_task*/
    int ones6;
    int ones4;
    ones6 = $countones(symbol[9:4]);
    ones4 = $countones(symbol[3:0]);
    if (ones4 != 2) return ones4 > 2;
    if (ones6 != 3) return ones6 > 3;
    return rd;
  endfunction

  // Encode straight from the sub-block tables
  function automatic symbol_t encode_direct(input logic [7:0] value, input bit k, input bit rd);
    /*verilator no_inline_task*/
    logic [5:0] code6;
    logic [3:0] code4;
    bit rd_middle;
    code6 = code6_negative(value[4:0], k);
    if (rd && ($countones(code6) != 3 || code6 == 6'b111000)) code6 = ~code6;
    rd_middle = ($countones(code6) != 3) ? !rd : rd;
    code4 = rd_middle ? code4_positive(value[7:5], value[4:0], k) :
        code4_negative(value[7:5], value[4:0], k);
    return {code6, code4};
  endfunction

  // Lookup tables, built on first use
  bit tables_ready = 1'b0;
  symbol_t encode_table[2][2][256];
  logic [7:0] decode_value[SYMBOLS];
  bit decode_k[SYMBOLS];
  bit decode_valid[2][SYMBOLS];
  bit decode_conflict = 1'b0;
  symbol_t invalid_symbols[2][$];

  function automatic void build_tables();
    symbol_t symbol;
    if (tables_ready) return;
    for (int s = 0; s < SYMBOLS; s++) begin
      decode_value[s] = '0;
      decode_k[s] = 1'b0;
      decode_valid[0][s] = 1'b0;
      decode_valid[1][s] = 1'b0;
    end

    // Enumerate every legal symbol
    for (int k = 0; k < 2; k++) begin
      for (int value = 0; value < 256; value++) begin
        for (int rd = 0; rd < 2; rd++) begin
          symbol = encode_direct(8'(value), k[0], rd[0]);
          encode_table[k][rd][value] = symbol;
          if (k == 1 && !is_valid_k(8'(value))) continue;
          if ((decode_valid[0][symbol] || decode_valid[1][symbol]) &&
              (decode_value[symbol] != 8'(value) || decode_k[symbol] != k[0]))
            decode_conflict = 1'b1;
          decode_value[symbol] = 8'(value);
          decode_k[symbol] = k[0];
          decode_valid[rd][symbol] = 1'b1;
        end
      end
    end

    // Sort illegal symbols by the disparity they leave
    invalid_symbols[0].delete();
    invalid_symbols[1].delete();
    for (int s = 0; s < SYMBOLS; s++) begin
      symbol = symbol_t'(s);
      if (decode_valid[0][s] || decode_valid[1][s]) continue;
      if (symbol_disparity(symbol, 1'b0) == symbol_disparity(symbol, 1'b1))
        invalid_symbols[symbol_disparity(symbol, 1'b0)].push_back(symbol);
    end
    tables_ready = 1'b1;
  endfunction

  // Encode one byte and advance running disparity
  function automatic symbol_t encode(input logic [7:0] value, input bit k, inout bit rd,
                                     output bit valid);
    symbol_t symbol;
    if (!tables_ready) build_tables();
    valid = !k || is_valid_k(value);
    if (!valid) begin
      symbol = invalid_symbols[rd][0];
    end else begin
      symbol = encode_table[k][rd][value];
    end
    rd = symbol_disparity(symbol, rd);
    return symbol;
  endfunction

  // Decode one symbol and advance running disparity
  function automatic void decode(input symbol_t symbol, inout bit rd, input bit rd_known,
                                 output logic [7:0] value, output bit k, output bit code_violation,
                                 output bit disparity_error);
    if (!tables_ready) build_tables();
    value = decode_value[symbol];
    k = decode_k[symbol];
    code_violation = !(decode_valid[0][symbol] || decode_valid[1][symbol]);
    disparity_error = !code_violation && rd_known && !decode_valid[rd][symbol];
    rd = symbol_disparity(symbol, rd);
  endfunction

  // Pick an illegal symbol that leaves the given disparity
  function automatic symbol_t invalid_symbol(input bit rd_after, input int unsigned pick);
    if (!tables_ready) build_tables();
    return invalid_symbols[rd_after][pick%invalid_symbols[rd_after].size()];
  endfunction

endpackage
