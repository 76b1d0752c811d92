// Loss-path tests: EDAC faults, resets of one domain, far-end resets

// Buffer RAM geometry from the region sizes. The wrapper keeps arrays of up to
// 4,096 bits in flops and puts larger ones in a grid of macros.
localparam int CODE_BITS = 39;
localparam int RX_CODE_BITS = 40;
localparam int MAX_CODE_BITS = 40;
localparam int SIDEBAND_GUESS = 12;
localparam int RAM_TX = 0;
localparam int RAM_RX = 1;
localparam int RAM_RETRY = 2;

localparam int TX_WORDS = VCS * TX_FRAMES * UNIT_ROWS;
localparam int RX_WORDS = VCS * RX_REGION_ROWS;
localparam int RETRY_WORDS = 16 * FRAME_ROWS;
localparam int VC_WIDTH = LANES * CODE_BITS + SIDEBAND_GUESS;
localparam int RX_WIDTH = LANES * RX_CODE_BITS + SIDEBAND_GUESS;
localparam int RETRY_WIDTH = LANES * CODE_BITS;

localparam bit TX_MACRO = TX_WORDS * VC_WIDTH > 4096;
localparam bit RX_MACRO = RX_WORDS * RX_WIDTH > 4096;
localparam bit RETRY_MACRO = RETRY_WORDS * RETRY_WIDTH > 4096;
localparam int TX_DEPTH = TX_WORDS <= 256 ? 256 : TX_WORDS <= 512 ? 512 : 1024;
localparam int RX_DEPTH = RX_WORDS <= 256 ? 256 : RX_WORDS <= 512 ? 512 : 1024;
localparam int RETRY_DEPTH = RETRY_WORDS <= 256 ? 256 : RETRY_WORDS <= 512 ? 512 : 1024;
localparam int TX_GRID_ROWS = (TX_WORDS + TX_DEPTH - 1) / TX_DEPTH;
localparam int RX_GRID_ROWS = (RX_WORDS + RX_DEPTH - 1) / RX_DEPTH;
localparam int RETRY_GRID_ROWS = (RETRY_WORDS + RETRY_DEPTH - 1) / RETRY_DEPTH;
localparam int VC_COLUMNS = (VC_WIDTH + 31) / 32;
localparam int RX_COLUMNS = (RX_WIDTH + 31) / 32;
localparam int RETRY_MACRO_WIDTH = RETRY_WIDTH <= 32 ? 32 : 64;
localparam int RETRY_COLUMNS = (RETRY_WIDTH + RETRY_MACRO_WIDTH - 1) / RETRY_MACRO_WIDTH;
localparam int SNAP_BITS = 256;
localparam int SNAP_WORDS = RX_WORDS > TX_WORDS ? (RX_WORDS > RETRY_WORDS ? RX_WORDS : RETRY_WORDS) :
    (TX_WORDS > RETRY_WORDS ? TX_WORDS : RETRY_WORDS);
localparam int BEAT_BYTES = 4 * LANES;

// The geometry above follows the wrapper only at the builds that run the loss
// tests, so the storage paths are elaborated there alone
localparam bit RAM_ACCESS = (LANES == 1 || LANES == 4) && VCS == 4 && RX_FRAMES == 16 &&
    TX_FRAMES == 4;

// Storage access, served by the blocks below
int ram_end;
int ram_kind;
int ram_op;
int ram_address;
int ram_bit;
event ram_event;
logic [SNAP_BITS-1:0] snapshot[SNAP_WORDS];

for (genvar e = 0; e < ENDS && RAM_ACCESS; e++) begin : gen_ram_access
  if (TX_MACRO) begin : g_tx
    for (genvar r = 0; r < TX_GRID_ROWS; r++) begin : g_row
      for (genvar c = 0; c < VC_COLUMNS; c++) begin : g_column
        always @(ram_event) begin
          if (ram_end == e && ram_kind == RAM_TX) begin
            if (ram_op == 0) begin
              for (int a = 0; a < TX_DEPTH && r * TX_DEPTH + a < TX_WORDS; a++)
              snapshot[r*TX_DEPTH+a][c*32+:32] =
                  gen_end[e].u_dut.u_vc_tx_buf.u_ram.g_macro.g_row[r].g_column[c].g_shape.u_macro.memory[a];
            end else if (ram_address / TX_DEPTH == r && ram_bit / 32 == c) begin
              gen_end[e].u_dut.u_vc_tx_buf.u_ram.g_macro.g_row[r].g_column[c].g_shape.u_macro.memory[ram_address % TX_DEPTH][ram_bit % 32] ^= 1'b1;
            end
          end
        end
      end
    end
  end else begin : g_tx_flop
    always @(ram_event) begin
      if (ram_end == e && ram_kind == RAM_TX) begin
        if (ram_op == 0) begin
          for (int a = 0; a < TX_WORDS; a++)
          snapshot[a] = SNAP_BITS'(gen_end[e].u_dut.u_vc_tx_buf.u_ram.g_flop.memory[a]);
        end else begin
          gen_end[e].u_dut.u_vc_tx_buf.u_ram.g_flop.memory[ram_address][ram_bit] ^= 1'b1;
        end
      end
    end
  end

  if (RX_MACRO) begin : g_rx
    for (genvar r = 0; r < RX_GRID_ROWS; r++) begin : g_row
      for (genvar c = 0; c < RX_COLUMNS; c++) begin : g_column
        always @(ram_event) begin
          if (ram_end == e && ram_kind == RAM_RX) begin
            if (ram_op == 0) begin
              for (int a = 0; a < RX_DEPTH && r * RX_DEPTH + a < RX_WORDS; a++)
              snapshot[r*RX_DEPTH+a][c*32+:32] =
                  gen_end[e].u_dut.u_vc_rx_buf.u_ram.g_macro.g_row[r].g_column[c].g_shape.u_macro.memory[a];
            end else if (ram_address / RX_DEPTH == r && ram_bit / 32 == c) begin
              gen_end[e].u_dut.u_vc_rx_buf.u_ram.g_macro.g_row[r].g_column[c].g_shape.u_macro.memory[ram_address % RX_DEPTH][ram_bit % 32] ^= 1'b1;
            end
          end
        end
      end
    end
  end else begin : g_rx_flop
    always @(ram_event) begin
      if (ram_end == e && ram_kind == RAM_RX) begin
        if (ram_op == 0) begin
          for (int a = 0; a < RX_WORDS; a++)
          snapshot[a] = SNAP_BITS'(gen_end[e].u_dut.u_vc_rx_buf.u_ram.g_flop.memory[a]);
        end else begin
          gen_end[e].u_dut.u_vc_rx_buf.u_ram.g_flop.memory[ram_address][ram_bit] ^= 1'b1;
        end
      end
    end
  end

  if (RETRY_MACRO) begin : g_retry
    for (genvar r = 0; r < RETRY_GRID_ROWS; r++) begin : g_row
      for (genvar c = 0; c < RETRY_COLUMNS; c++) begin : g_column
        always @(ram_event) begin
          if (ram_end == e && ram_kind == RAM_RETRY) begin
            if (ram_op == 0) begin
              for (int a = 0; a < RETRY_DEPTH && r * RETRY_DEPTH + a < RETRY_WORDS; a++)
              snapshot[r*RETRY_DEPTH+a][c*RETRY_MACRO_WIDTH+:RETRY_MACRO_WIDTH] =
                  gen_end[e].u_dut.u_retry_buf.u_ram.g_macro.g_row[r].g_column[c].g_shape.u_macro.memory[a];
            end else if (ram_address / RETRY_DEPTH == r && ram_bit / RETRY_MACRO_WIDTH == c) begin
              gen_end[e].u_dut.u_retry_buf.u_ram.g_macro.g_row[r].g_column[c].g_shape.u_macro.memory[ram_address % RETRY_DEPTH][ram_bit % RETRY_MACRO_WIDTH] ^= 1'b1;
            end
          end
        end
      end
    end
  end else begin : g_retry_flop
    always @(ram_event) begin
      if (ram_end == e && ram_kind == RAM_RETRY) begin
        if (ram_op == 0) begin
          for (int a = 0; a < RETRY_WORDS; a++)
          snapshot[a] = SNAP_BITS'(gen_end[e].u_dut.u_retry_buf.u_ram.g_flop.memory[a]);
        end else begin
          gen_end[e].u_dut.u_retry_buf.u_ram.g_flop.memory[ram_address][ram_bit] ^= 1'b1;
        end
      end
    end
  end
end

function automatic string ram_name(input int kind);
  case (kind)
    RAM_TX: return "TX buffer";
    RAM_RX: return "RX buffer";
    default: return "retry buffer";
  endcase
endfunction

function automatic int ram_words(input int kind);
  case (kind)
    RAM_TX: return TX_WORDS;
    RAM_RX: return RX_WORDS;
    default: return RETRY_WORDS;
  endcase
endfunction

function automatic int ram_bits(input int kind);
  case (kind)
    RAM_TX: return TX_MACRO ? 32 * VC_COLUMNS : VC_WIDTH;
    RAM_RX: return RX_MACRO ? 32 * RX_COLUMNS : RX_WIDTH;
    default: return RETRY_MACRO ? RETRY_MACRO_WIDTH * RETRY_COLUMNS : RETRY_WIDTH;
  endcase
endfunction

// Copy one RAM of one end into the snapshot
task automatic take_snapshot(input int end_id, input int kind);
  if (!RAM_ACCESS) fail("buffer RAM access is built only at LANES 1 and 4 with default VCS and depths");
  ram_end  = end_id;
  ram_kind = kind;
  ram_op   = 0;
  ->ram_event;
  #1ps;
endtask

task automatic flip_ram_bit(input int end_id, input int kind, input int address, input int bit_index);
  if (!RAM_ACCESS) fail("buffer RAM access is built only at LANES 1 and 4 with default VCS and depths");
  ram_end = end_id;
  ram_kind = kind;
  ram_op = 1;
  ram_address = address;
  ram_bit = bit_index;
  ->ram_event;
  #1ps;
endtask

// SECDED as the specification defines it: Hamming positions 1 to N, check bits at the powers
// of two, data bits ascending elsewhere, and bit 0 the even parity of positions 1 to N
function automatic logic [63:0] secded_code(input logic [47:0] data, input int data_bits);
  logic [63:0] code;
  int position;
  int placed;
  int last;
  bit parity;
  code = '0;
  placed = 0;
  position = 1;
  while (placed < data_bits) begin
    if ((position & (position - 1)) != 0) begin
      code[position] = data[placed];
      placed++;
    end
    position++;
  end
  last = position - 1;
  for (int i = 0; (1 << i) <= last; i++) begin
    parity = 1'b0;
    for (int p = 1; p <= last; p++) if ((p & (1 << i)) != 0 && p != (1 << i)) parity ^= code[p];
    code[1<<i] = parity;
  end
  parity = 1'b0;
  for (int p = 1; p <= last; p++) parity ^= code[p];
  code[0] = parity;
  return code;
endfunction

// A stored code of n bits with a zero syndrome and even overall parity
function automatic bit secded_valid(input logic [63:0] code, input int n);
  int syndrome;
  bit parity;
  syndrome = 0;
  parity = 1'b0;
  for (int p = 0; p < n; p++) begin
    parity ^= code[p];
    if (p > 0 && code[p]) syndrome ^= p;
  end
  return syndrome == 0 && !parity;
endfunction

// Row layout, learned from stored rows: code offset per word slot and of the sideband
int slot_offset[3][TB_MAX_LANES];
int sideband_offset[3];
bit layout_known[3];

// Word codewords are 39 bits, except in the RX buffer, where the packet toggle is bit 32
function automatic int code_bits(input int kind);
  return kind == RAM_RX ? RX_CODE_BITS : CODE_BITS;
endfunction

function automatic logic [MAX_CODE_BITS-1:0] word_code(input int kind, input logic [31:0] word,
                                                       input bit toggle);
  logic [63:0] code;
  code = kind == RAM_RX ? secded_code({toggle, word}, 33) : secded_code(word, 32);
  return MAX_CODE_BITS'(code[MAX_CODE_BITS-1:0] & ((64'(1) << code_bits(kind)) - 1));
endfunction

// Codes of one word, with toggle 0 and 1 in the RX buffer
typedef logic [MAX_CODE_BITS-1:0] word_codes_t[2];

function automatic word_codes_t codes_of(input int kind, input logic [31:0] word);
  word_codes_t codes;
  codes[0] = word_code(kind, word, 1'b0);
  codes[1] = word_code(kind, word, 1'b1);
  return codes;
endfunction

// Offset of one word's code in a row of the snapshot; -1 when absent
function automatic int code_offset(input int kind, input int address, input word_codes_t codes,
                                   input int offset_low, input int offset_high);
  logic [MAX_CODE_BITS-1:0] mask;
  logic [MAX_CODE_BITS-1:0] stored;
  mask = MAX_CODE_BITS'((64'(1) << code_bits(kind)) - 1);
  for (int o = offset_low; o <= offset_high && o + code_bits(kind) <= ram_bits(kind); o++) begin
    stored = snapshot[address][o+:MAX_CODE_BITS] & mask;
    if (stored == codes[0] || (kind == RAM_RX && stored == codes[1])) return o;
  end
  return -1;
endfunction

// Search the snapshot for the code of one word; -1 when it is not stored
function automatic int find_word(input int kind, input logic [31:0] word, output int slot);
  word_codes_t codes;
  int offset;
  codes = codes_of(kind, word);
  slot  = -1;
  for (int a = 0; a < ram_words(kind); a++) begin
    if (layout_known[kind]) begin
      for (int j = 0; j < LANES; j++) begin
        if (code_offset(kind, a, codes, slot_offset[kind][j], slot_offset[kind][j]) >= 0) begin
          slot = j;
          return a;
        end
      end
    end else begin
      offset = code_offset(kind, a, codes, 0, ram_bits(kind));
      if (offset >= 0) begin
        slot = offset;
        return a;
      end
    end
  end
  return -1;
endfunction

// Learn the layout from a stored row whose first word is word 0 of a row of a packet, and
// check it against the specified row format: words upwards from bit 0, the sideband above
task automatic learn_layout(input int end_id, input int kind, input int source_end, input int vc,
                            input int number, output bit ok);
  int address;
  int offset;
  logic [63:0] sideband;
  ok = 1'b0;
  if (layout_known[kind]) begin
    ok = 1'b1;
    return;
  end
  take_snapshot(end_id, kind);
  address = find_word(kind, payload_tag(source_end, vc, number, 0), offset);
  if (address < 0) return;
  slot_offset[kind][0] = offset;
  for (int j = 1; j < LANES; j++) begin
    slot_offset[kind][j] = code_offset(kind, address,
                                       codes_of(kind, payload_tag(source_end, vc, number, j)), 0,
                                       ram_bits(kind));
    if (slot_offset[kind][j] < 0) return;
  end
  for (int j = 0; j < LANES; j++) begin
    if (slot_offset[kind][j] != j * code_bits(kind)) begin
      $display("  %s row %0d: word %0d code at bit %0d, the row format puts it at bit %0d",
               ram_name(kind), address, j, slot_offset[kind][j], j * code_bits(kind));
      return;
    end
  end
  sideband_offset[kind] = -1;
  if (kind != RAM_RETRY) begin
    sideband_offset[kind] = LANES * code_bits(kind);
    sideband = 64'(snapshot[address] >> sideband_offset[kind]);
    ok = 1'b0;
    for (int n = 5; n <= 16; n++) if (secded_valid(sideband, n) && sideband[n-1+:8] == '0) ok = 1'b1;
    if (!ok) begin
      $display("  %s row %0d: no valid sideband code at bit %0d (%016x)", ram_name(kind), address,
               sideband_offset[kind], sideband);
      return;
    end
  end
  layout_known[kind] = 1'b1;
  ok = 1'b1;
  $display("  %s layout from row %0d: %0d-bit word codes from bit 0, sideband code at bit %0d",
           ram_name(kind), address, code_bits(kind), sideband_offset[kind]);
endtask

// Damage one stored code: one bit is correctable, two bits are not
task automatic damage_code(input int end_id, input int kind, input int address, input int slot,
                           input bit uncorrectable);
  int base;
  int first;
  int second;
  base  = slot < 0 ? sideband_offset[kind] : slot_offset[kind][slot];
  first = slot < 0 ? 1 : test_rng.below(code_bits(kind));
  flip_ram_bit(end_id, kind, address, base + first);
  if (uncorrectable) begin
    second = slot < 0 ? 2 : (first + 1 + test_rng.below(code_bits(kind) - 1)) % code_bits(kind);
    flip_ram_bit(end_id, kind, address, base + second);
  end
endtask

// Find a packet word in one RAM and damage its row; return 0 when the word is not stored
task automatic damage_word(input int end_id, input int kind, input int source_end, input int vc,
                           input int number, input int word, input bit sideband,
                           input bit uncorrectable, output bit done);
  int address;
  int slot;
  take_snapshot(end_id, kind);
  address = find_word(kind, payload_tag(source_end, vc, number, word), slot);
  done = address >= 0;
  if (!done) return;
  damage_code(end_id, kind, address, sideband ? -1 : slot, uncorrectable);
  $display("  %s of end %s row %0d: %s error in the %s of the row holding word %0d of packet %0d vc %0d",
           ram_name(kind), end_name(end_id), address, pick(uncorrectable, "double", "single"),
           pick(sideband, "sideband", "data"), word, number, vc);
endtask

// Mark the words of a row that may be delivered damaged
function automatic void mark_row_corrupt(input int source_end, input int vc, input int number,
                                         input int row);
  for (int j = 0; j < LANES; j++)
  env.sb.loss.corrupt[payload_tag(source_end, vc, number, row * LANES + j)] = 1'b1;
endfunction

// Outcome of one damaged packet, recorded at the sink
typedef struct {
  int source_end;
  int vc;
  int number;
  int length;
  int kind;
  int bytes_low;
  int bytes_high;
  string what;
} loss_expect_t;

localparam int OUTCOME_INTACT = 0;
localparam int OUTCOME_TUSER = 1;
localparam int OUTCOME_ERROR_BEAT = 2;

loss_expect_t outcome_expected[$];

// Compare each damaged packet's ending with what the specification gives
function automatic void check_outcomes();
  loss_expect_t x;
  string kinds[3] = '{"intact", "tuser on a data beat", "an error end beat"};
  foreach (outcome_expected[i]) begin
    x = outcome_expected[i];
    if (!env.sb.loss.outcome_kind[x.source_end][x.vc].exists(x.number)) begin
      env.mismatches.push_back($sformatf(
                               "%s: packet %0d of end %s vc %0d never ended at the far sink",
                               x.what,
                               x.number,
                               end_name(
                                   x.source_end
                               ),
                               x.vc
                               ));
      continue;
    end
    $display("  %s: packet %0d of end %s vc %0d (%0d bytes) ended with %s after %0d bytes",
             x.what, x.number, end_name(x.source_end), x.vc, x.length, kinds[env.sb.loss.outcome_kind[
             x.source_end][x.vc][x.number]], env.sb.loss.outcome_bytes[x.source_end][x.vc][x.number]);
    if (env.sb.loss.outcome_kind[x.source_end][x.vc][x.number] != x.kind)
      env.mismatches.push_back($sformatf(
                               "%s: packet %0d ended with %s, expected %s",
                               x.what,
                               x.number,
                               kinds[env.sb.loss.outcome_kind[x.source_end][x.vc][x.number]],
                               kinds[x.kind]
                               ));
    else if (env.sb.loss.outcome_bytes[x.source_end][x.vc][x.number] < x.bytes_low ||
             env.sb.loss.outcome_bytes[x.source_end][x.vc][x.number] > x.bytes_high)
      env.mismatches.push_back($sformatf(
                               "%s: packet %0d ended after %0d bytes, expected %0d to %0d",
                               x.what,
                               x.number,
                               env.sb.loss.outcome_bytes[x.source_end][x.vc][x.number],
                               x.bytes_low,
                               x.bytes_high
                               ));
  end
endfunction

function automatic void expect_outcome(input string what, input int source_end, input int vc,
                                       input int number, input int kind, input int bytes_low,
                                       input int bytes_high);
  loss_expect_t x;
  packet_c packet;
  x.what = what;
  x.source_end = source_end;
  x.vc = vc;
  x.number = number;
  x.kind = kind;
  x.bytes_low = bytes_low;
  x.bytes_high = bytes_high;
  x.length = 0;
  foreach (env.sb.expected[source_end][vc][i])
  if (env.sb.expected[source_end][vc][i].number == number)
    x.length = env.sb.expected[source_end][vc][i].length;
  outcome_expected.push_back(x);
endfunction

function automatic int packet_length(input int source_end, input int vc, input int number);
  foreach (env.sb.expected[source_end][vc][i])
  if (env.sb.expected[source_end][vc][i].number == number)
    return env.sb.expected[source_end][vc][i].length;
  return -1;
endfunction

function automatic int rows_of_bytes(input int bytes);
  return (bytes + BEAT_BYTES - 1) / BEAT_BYTES;
endfunction

// Packet number of a frame from its first word. Byte 3 of the first word of a packet of 1 to 3
// bytes is not packet data, so the number of such a frame comes from byte 0 and the packets
// still queued on its VC.
// Packet of each continuation frame of one word, taken from the packet open on its VC, because
// the unused bytes of a partial last word are sent as zero
int short_frame_packet[ENDS][int];

function automatic int frame_number(input int source_end, input frame_record_t frame);
  logic [31:0] tag;
  logic [7:0] low;
  tag = frame.first_word;
  if (!frame.first && short_frame_packet[source_end].exists(frame.id))
    return short_frame_packet[source_end][frame.id];
  if (!frame.first) return int'(tag[27:16]);
  low = tag[7:0] ^ {1'(source_end), 3'(frame.vc), 4'h0};
  foreach (env.sb.expected[source_end][frame.vc][i]) begin
    if (env.sb.expected[source_end][frame.vc][i].number == int'(tag[27:16])) return int'(tag[27:16]);
  end
  foreach (env.sb.expected[source_end][frame.vc][i]) begin
    if (env.sb.expected[source_end][frame.vc][i].length < 4 &&
        8'(env.sb.expected[source_end][frame.vc][i].number) == low)
      return env.sb.expected[source_end][frame.vc][i].number;
  end
  if (tag[31] == 1'(source_end) && int'(tag[30:28]) == frame.vc) return int'(tag[27:16]);

  // A short packet that was already delivered gets a number of its own that no packet has
  return -2 - frame.id;
endfunction

// Name the continuation frames of one word sent by one end
function automatic void number_short_frames(input int source_end);
  int open_number[TB_MAX_VCS];
  frame_record_t frame;
  foreach (open_number[v]) open_number[v] = -1;
  short_frame_packet[source_end].delete();
  foreach (env.link.frames[source_end][i]) begin
    frame = env.link.frames[source_end][i];
    if (frame.bcast || frame.replay) continue;
    if (!frame.first && frame.words == 1 && open_number[frame.vc] >= 0)
      short_frame_packet[source_end][frame.id] = open_number[frame.vc];
    open_number[frame.vc] = frame_number(source_end, frame);
  end
endfunction

// Highest packet number of a VC with a frame seen on the sending PHY port
function automatic int last_packet_sent(input int source_end, input int vc);
  int highest;
  logic [31:0] tag;
  int frame_vc;
  int frame_no;
  highest = -1;
  foreach (env.link.frames[source_end][i]) begin
    if (env.link.frames[source_end][i].bcast || env.link.frames[source_end][i].vc != vc) continue;
    tag = env.link.frames[source_end][i].first_word;
    frame_vc = env.link.frames[source_end][i].vc;
    frame_no = frame_number(source_end, env.link.frames[source_end][i]);
    if (frame_no > highest) highest = frame_no;
  end
  if (env.link.in_frame[source_end] && !env.link.current[source_end].bcast &&
      env.link.current[source_end].vc == vc && env.link.current[source_end].words > 0) begin
    tag = env.link.current[source_end].first_word;
    frame_vc = env.link.current[source_end].vc;
    frame_no = frame_number(source_end, env.link.current[source_end]);
    if (frame_no > highest) highest = frame_no;
  end
  return highest;
endfunction

// Fill both buffers: A sends on vc 0 and 1 while B's sink is stalled, until A stops accepting
task automatic fill_and_stall(input int length_min, input int length_max);
  int accepted_before;
  int waited;
  env.cfg.length_min = length_min;
  env.cfg.length_max = length_max;
  env.cfg.ready_percent = 0;
  env.cfg.gap_percent = 0;
  for (int v = 0; v < VCS; v++) env.cfg.packets[END_A][v] = v < 2 ? -1 : 0;
  waited = 0;
  do begin
    accepted_before = env.sb.accepted_total(END_A);
    run_link(1000);
    waited += 1000;
  end while (env.sb.accepted_total(END_A) != accepted_before && waited < 60000);
  if (env.sb.accepted_total(END_A) != accepted_before)
    fail("A still accepts packets with B's sink stalled after 60000 link cycles");
  stop_traffic();
  $display("  buffers full: %0d packets accepted at A and not delivered", env.sb.outstanding());
endtask

// Release the sinks and wait until everything is delivered
task automatic release_and_drain(input string what);
  env.cfg.ready_percent = 100;
  wait_delivered(what);
endtask

// Counters of one end, printed
task automatic loss_counters(input int end_id, output counters_t c);
  read_counters(end_id, c);
  print_counters(end_id, c);
endtask

function automatic void expect_no_link_errors(input string name, input counters_t c);
  for (int l = 0; l < LANES; l++)
  expect_equal($sformatf("%s LANE_DISCONNECT[%0d]", name, l), c.lane_disconnect[l], 0);
  expect_equal({name, " CRC8_ERR"}, c.crc8, 0);
  expect_equal({name, " BABBLE"}, c.babble, 0);
endfunction

// Correctable errors in the TX, RX and retry buffers are fixed and counted
task automatic test_loss_edac_correct();
  int rounds;
  int tx_done;
  int rx_done;
  int retry_done;
  int head;
  int sent;
  int number;
  int length;
  int lane;
  int frame_index;
  int position;
  int attempts;
  bit ok;
  bit hit;
  realtime start;
  realtime damage_time;
  realtime hit_time;
  frame_record_t frame;
  counters_t ca;
  counters_t cb;
  logic [31:0] tag;
  test_rng = new(env.cfg.seed, 32'h501);
  rounds = 3;
  void'($value$plusargs("ROUNDS=%d", rounds));
  bring_up();
  start = now();
  clear_all_counters();
  tx_done = 0;
  rx_done = 0;
  retry_done = 0;

  // Stored rows stay in the RAM, so the layouts can be learned from packets already delivered
  env.cfg.length_min = 4 * BEAT_BYTES;
  env.cfg.length_max = 8 * BEAT_BYTES;
  set_traffic(END_A, 4);
  wait_delivered("layout packets");
  run_link(200);
  learn_layout(END_B, RAM_RX, END_A, 0, 3, ok);
  if (!ok) fail("can't find the code of a delivered word in B's RX buffer RAM");
  learn_layout(END_A, RAM_TX, END_A, 0, 3, ok);
  if (!ok) fail("can't find the code of a sent word in A's TX buffer RAM");
  learn_layout(END_A, RAM_RETRY, END_A, 0, 3, ok);
  if (!ok) fail("can't find the code of a sent word in A's retry buffer RAM");

  for (int round = 0; round < rounds; round++) begin
    $display("phase: round %0d, single-bit errors in stored rows with both buffers full", round);
    fill_and_stall(6 * BEAT_BYTES, 40 * BEAT_BYTES);

    // RX buffer at B: packets two or more behind the head, data and sideband
    for (int v = 0; v < 2; v++) begin
      for (int i = 2; i < env.sb.expected[END_A][v].size() && i < 5; i++) begin
        number = env.sb.expected[END_A][v][i].number;
        length = env.sb.expected[END_A][v][i].length;
        if (number > last_packet_sent(END_A, v) - 1) break;
        damage_word(END_B, RAM_RX, END_A, v, number, LANES * test_rng.below(rows_of_bytes(length)),
                    i == 3, 1'b0, ok);
        if (ok) rx_done++;
      end
    end

    // TX buffer at A: packets not yet sent, past the next one
    for (int v = 0; v < 2; v++) begin
      sent = last_packet_sent(END_A, v);
      for (int i = 0; i < env.sb.expected[END_A][v].size(); i++) begin
        number = env.sb.expected[END_A][v][i].number;
        length = env.sb.expected[END_A][v][i].length;
        if (number < sent + 1) continue;
        damage_word(END_A, RAM_TX, END_A, v, number,
                    LANES * (2 + test_rng.below(rows_of_bytes(length) - 2)), (number % 2) == 1,
                    1'b0, ok);
        if (ok) tx_done++;
        if (number >= sent + 2) break;
      end
    end
    release_and_drain($sformatf("round %0d", round));
  end

  // Retry buffer at A: damage a frame on the line, then its stored first row before the replay
  $display("phase: single-bit errors in retry-buffer rows of frames that are replayed");
  env.cfg.length_min = 1;
  env.cfg.length_max = 600;
  env.cfg.ready_percent = 100;
  env.cfg.gap_percent = 10;
  set_traffic(END_A, -1);
  attempts = 0;
  while (retry_done < rounds * 2 && attempts < 40) begin
    attempts++;
    run_link(300 + test_rng.below(300));
    lane = test_rng.below(LANES);
    inject(AB, lane, INJECT_SILENT, KIND_DATA, 0, test_rng.below(4), 3000, hit, damage_time,
           hit_time);
    if (!hit) continue;
    if (!env.link.locate(END_A, lane, hit_time, frame_index, position)) continue;
    if (!env.link.find_frame(END_A, frame_index, frame) || frame.bcast || frame.replay) continue;
    tag = frame.first_word;
    damage_word(END_A, RAM_RETRY, END_A, int'(tag[30:28]), int'(tag[27:16]), tag_word(tag),
                1'b0, 1'b0, ok);
    if (ok) retry_done++;
    run_link(400);
  end
  finish_traffic("retry-buffer errors", start);

  // Every error corrected, counted once per row, and nothing lost
  loss_counters(END_A, ca);
  loss_counters(END_B, cb);
  $display("  single-bit errors: %0d in B's RX buffer, %0d in A's TX buffer, %0d in A's retry buffer",
           rx_done, tx_done, retry_done);
  if (rx_done == 0 || tx_done == 0 || retry_done == 0)
    fail("a buffer received no injected error, so the test checked nothing there");
  expect_equal("end B EDAC_CORRECT", cb.edac_correct, rx_done);
  expect_equal("end A EDAC_CORRECT", ca.edac_correct, tx_done + retry_done);
  expect_equal("end A EDAC_FAIL", ca.edac_fail, 0);
  expect_equal("end B EDAC_FAIL", cb.edac_fail, 0);
  expect_range("end A RETRY", ca.retry, retry_done, attempts * 3);
  expect_no_link_errors("end A", ca);
  expect_no_link_errors("end B", cb);
  report_mismatches("EDAC counters");
endtask

// Uncorrectable errors: RX rows end the packet with an error end beat, TX and retry rows with
// EEP, and no credit leaks
task automatic test_loss_edac_fail();
  int rounds;
  int tx_done;
  int rx_done;
  int retry_done;
  int continuation;
  int sent;
  int number;
  int length;
  int row;
  int rows;
  int lane;
  int frame_index;
  int position;
  int attempts;
  int first_word_index;
  int frame_number;
  int frames;
  bit ok;
  bit hit;
  realtime start;
  realtime damage_time;
  realtime hit_time;
  frame_record_t frame;
  counters_t ca;
  counters_t cb;
  logic [31:0] tag;
  test_rng = new(env.cfg.seed, 32'h502);
  rounds = 3;
  void'($value$plusargs("ROUNDS=%d", rounds));
  bring_up();
  env.sb.loss = new(LANES);
  start = now();
  clear_all_counters();
  tx_done = 0;
  rx_done = 0;
  retry_done = 0;
  continuation = 0;

  env.cfg.length_min = 4 * BEAT_BYTES;
  env.cfg.length_max = 8 * BEAT_BYTES;
  set_traffic(END_A, 4);
  wait_delivered("layout packets");
  run_link(200);
  learn_layout(END_B, RAM_RX, END_A, 0, 3, ok);
  if (!ok) fail("can't find the code of a delivered word in B's RX buffer RAM");
  learn_layout(END_A, RAM_TX, END_A, 0, 3, ok);
  if (!ok) fail("can't find the code of a sent word in A's TX buffer RAM");
  learn_layout(END_A, RAM_RETRY, END_A, 0, 3, ok);
  if (!ok) fail("can't find the code of a sent word in A's retry buffer RAM");

  for (int round = 0; round < rounds; round++) begin
    $display("phase: round %0d, double-bit errors in stored rows with both buffers full", round);
    fill_and_stall(6 * BEAT_BYTES, 40 * BEAT_BYTES);

    // RX buffer at B: a middle row, then a last row, of packets behind the head
    for (int v = 0; v < 2; v++) begin
      for (int i = 2; i < env.sb.expected[END_A][v].size() && i < 4; i++) begin
        number = env.sb.expected[END_A][v][i].number;
        length = env.sb.expected[END_A][v][i].length;
        if (number > last_packet_sent(END_A, v) - 1) break;
        rows = rows_of_bytes(length);
        row = i == 2 ? 1 + test_rng.below(rows - 2) : rows - 1;
        damage_word(END_B, RAM_RX, END_A, v, number, row * LANES, 1'b0, 1'b1, ok);
        if (!ok) continue;
        rx_done++;
        env.sb.loss.corrupt[payload_tag(END_A, v, number, row * LANES)] = 1'b1;
        expect_outcome(pick(i == 2, "RX row in the middle", "RX last row"), END_A, v, number,
                       OUTCOME_ERROR_BEAT, row * BEAT_BYTES, row * BEAT_BYTES);
      end
    end

    // TX buffer at A: a row of a packet not yet sent; the frame ends with EEP after it
    for (int v = 0; v < 2; v++) begin
      sent = last_packet_sent(END_A, v);
      for (int i = 0; i < env.sb.expected[END_A][v].size(); i++) begin
        number = env.sb.expected[END_A][v][i].number;
        length = env.sb.expected[END_A][v][i].length;
        if (number < sent + 1) continue;
        rows = rows_of_bytes(length);
        row = 2 + test_rng.below(rows - 2);
        damage_word(END_A, RAM_TX, END_A, v, number, row * LANES, 1'b0, 1'b1, ok);
        if (ok) begin
          tx_done++;
          mark_row_corrupt(END_A, v, number, row);
          expect_outcome("TX row", END_A, v, number, OUTCOME_TUSER, row * BEAT_BYTES + 1,
                         row * BEAT_BYTES + BEAT_BYTES < length ? row * BEAT_BYTES + BEAT_BYTES :
                             length);
        end
        break;
      end
    end
    release_and_drain($sformatf("round %0d", round));
  end

  // Retry buffer at A: the replayed frame ends with EEP, later frames of its packet are dropped
  $display("phase: double-bit errors in retry-buffer rows of frames that are replayed");
  env.cfg.length_min = 2 * 4 * FRAME_WORDS;
  env.cfg.length_max = 4 * 4 * FRAME_WORDS;
  env.cfg.ready_percent = 100;
  env.cfg.gap_percent = 10;
  set_traffic(END_A, -1);
  attempts = 0;
  while (retry_done < rounds * 2 && attempts < 40) begin
    attempts++;
    run_link(300 + test_rng.below(300));
    lane = test_rng.below(LANES);
    inject(AB, lane, INJECT_SILENT, KIND_DATA, 0, test_rng.below(4), 3000, hit, damage_time,
           hit_time);
    if (!hit) continue;
    if (!env.link.locate(END_A, lane, hit_time, frame_index, position)) continue;
    if (!env.link.find_frame(END_A, frame_index, frame) || frame.bcast || frame.replay) continue;
    tag = frame.first_word;
    number = int'(tag[27:16]);
    first_word_index = tag_word(tag);
    length = packet_length(END_A, int'(tag[30:28]), number);
    if (length < 0) continue;
    damage_word(END_A, RAM_RETRY, END_A, int'(tag[30:28]), number, first_word_index, 1'b0, 1'b1,
                ok);
    if (!ok) continue;
    retry_done++;
    mark_row_corrupt(END_A, int'(tag[30:28]), number, first_word_index / LANES);
    frame_number = first_word_index / FRAME_WORDS;
    frames = (length + 4 * FRAME_WORDS - 1) / (4 * FRAME_WORDS);
    continuation += frames - frame_number - 1;
    expect_outcome("retry row", END_A, int'(tag[30:28]), number, OUTCOME_TUSER,
                   (frame_number + 1) * 4 * FRAME_WORDS < length ?
                       (frame_number + 1) * 4 * FRAME_WORDS : length,
                   (frame_number + 1) * 4 * FRAME_WORDS < length ?
                       (frame_number + 1) * 4 * FRAME_WORDS : length);
    run_link(600);
  end
  stop_traffic();
  wait_delivered("retry-buffer errors");

  // A full-rate run on every VC must still reach full credit
  $display("phase: full-rate run on every VC after the uncorrectable errors");
  env.cfg.length_min = 1;
  env.cfg.length_max = 1100;
  env.cfg.gap_percent = 0;
  for (int v = 0; v < VCS; v++) env.cfg.packets[END_A][v] = env.sb.accepted[END_A][v] + 60;
  finish_traffic("full-rate run", start);

  loss_counters(END_A, ca);
  loss_counters(END_B, cb);
  $display("  double-bit errors: %0d in B's RX buffer, %0d in A's TX buffer, %0d in A's retry buffer",
           rx_done, tx_done, retry_done);
  if (rx_done == 0 || tx_done == 0 || retry_done == 0)
    fail("a buffer received no injected error, so the test checked nothing there");
  check_outcomes();
  expect_equal("end B EDAC_FAIL", cb.edac_fail, rx_done);
  expect_equal("end A EDAC_FAIL", ca.edac_fail, tx_done + retry_done);
  expect_equal("end A EDAC_CORRECT", ca.edac_correct, 0);
  expect_equal("end B EDAC_CORRECT", cb.edac_correct, 0);
  expect_equal("end B DROP_CONTINUATION", cb.drop_continuation, continuation);
  expect_equal("end B DROP_RX_RESET", cb.drop_rx_reset, 0);
  expect_equal("packets missing at B", env.sb.loss.total_missing(END_A), 0);
  expect_no_link_errors("end A", ca);
  expect_no_link_errors("end B", cb);
  report_mismatches("uncorrectable errors");
endtask

// Damage a row as soon as it is written, before the RX side can read it
task automatic damage_on_write(input int number, input int word, input bit sideband,
                               input int max_cycles, output bit done);
  int waited;
  waited = 0;
  done = 1'b0;
  while (!done && waited < max_cycles) begin
    @(posedge link_clk);
    #1ps;
    waited++;
    damage_word(END_B, RAM_RX, END_A, 0, number, word, sideband, 1'b1, done);
  end
endtask

// Wait for FCTs, then return B's credit for A on vc 0
task automatic credit_now(output int credit);
  run_link(2 * CHANNEL_LATENCY + 1200);
  credit = (env.link.latest_limit[END_B][0] - env.link.charged[END_A][0] + CREDIT_MODULO) %
      CREDIT_MODULO;
endtask

// One or two packets from A on vc 0, sent while B's sink is stalled
task automatic send_stalled(input int lengths[$], output int first_number);
  first_number = env.sb.accepted[END_A][0];
  foreach (lengths[i]) begin
    env.cfg.length_min = lengths[i];
    env.cfg.length_max = lengths[i];
    env.cfg.packets[END_A][0] = env.sb.accepted[END_A][0] + 1;
    while (env.sb.accepted[END_A][0] < env.cfg.packets[END_A][0]) run_link(1);
  end
endtask

// An uncorrectable RX row read while the user stalls: the flush goes on and frees every row
task automatic test_loss_rx_stall();
  int number;
  int credit;
  int rows;
  int lengths[$];
  int edac_expected;
  int target;
  bit ok;
  bit presented;
  realtime start;
  counters_t ca;
  counters_t cb;
  test_rng = new(env.cfg.seed, 32'h503);
  bring_up();
  env.sb.loss = new(LANES);
  start = now();
  clear_all_counters();
  env.cfg.gap_percent = 0;
  env.cfg.length_min = 4 * BEAT_BYTES;
  env.cfg.length_max = 8 * BEAT_BYTES;
  set_traffic(END_A, 4);
  wait_delivered("layout packets");
  run_link(200);
  learn_layout(END_B, RAM_RX, END_A, 0, 3, ok);
  if (!ok) fail("can't find the code of a delivered word in B's RX buffer RAM");
  edac_expected = 0;

  if ($test$plusargs("SIDEBAND")) begin
    rx_sideband_case(edac_expected);
    finish_rx_stall(start, edac_expected);
    return;
  end

  // Case 1: the first row of a three-frame packet, user stalled
  $display("phase: double-bit error in the first row of a three-frame packet, B's sink stalled");
  env.cfg.ready_percent = 0;
  run_link(50);
  lengths = '{3 * 4 * FRAME_WORDS - 6};
  target = env.sb.accepted[END_A][0];
  fork
    send_stalled(lengths, number);
    damage_on_write(target, 0, 1'b0, 400, ok);
  join
  if (!ok) fail("the first row of the stalled packet was not found in B's RX buffer RAM");
  edac_expected++;
  env.sb.loss.corrupt[payload_tag(END_A, 0, number, 0)] = 1'b1;
  expect_outcome("first row, user stalled", END_A, 0, number, OUTCOME_ERROR_BEAT, 0, 0);
  rows = rows_of_bytes(lengths[0]);
  credit_now(credit);
  presented = rx_tvalid[END_B][0] && rx_tlast[END_B][0] && rx_tuser[END_B][0] &&
      rx_tkeep[END_B][0] == '0;
  $display("  with the sink stalled: credit %0d rows of %0d, error end beat %s", credit,
           RX_REGION_ROWS - 1, pick(presented, "presented", "not presented"));
  expect_range($sformatf("credit after flushing a stalled packet of %0d rows", rows), credit,
               RX_REGION_ROWS - 2, RX_REGION_ROWS - 1);
  report_mismatches("flush while the user stalls");
  env.cfg.ready_percent = 100;
  run_link(200);

  // Case 2: a one-row packet whose only row is damaged, another packet right behind it
  $display("phase: double-bit error in the last row of a packet, the next packet behind it");
  env.cfg.ready_percent = 0;
  run_link(50);
  lengths = '{BEAT_BYTES - 1, 2 * 4 * FRAME_WORDS + 5};
  target = env.sb.accepted[END_A][0];
  fork
    send_stalled(lengths, number);
    damage_on_write(target, 0, 1'b0, 400, ok);
  join
  if (!ok) fail("the row of the one-row packet was not found in B's RX buffer RAM");
  edac_expected++;
  env.sb.loss.corrupt[payload_tag(END_A, 0, number, 0)] = 1'b1;
  expect_outcome("only row, user stalled", END_A, 0, number, OUTCOME_ERROR_BEAT, 0, 0);
  expect_outcome("packet after a damaged last row", END_A, 0, number + 1, OUTCOME_INTACT,
                 lengths[1], lengths[1]);
  run_link(1000);
  env.cfg.ready_percent = 100;
  run_link(1500);

  finish_rx_stall(start, edac_expected);
endtask

// Uncorrectable sidebands of the last row of a packet and the first row of the next, user stalled
task automatic rx_sideband_case(inout int edac_expected);
  int number;
  int credit;
  int lengths[$];
  int target;
  bit ok;
  // Sidebands of the last row of one packet and the first row of the next
  $display("phase: uncorrectable sidebands of a packet's last row and the next packet's first row");
  env.cfg.ready_percent = 0;
  run_link(50);
  lengths = '{2 * BEAT_BYTES, 4 * 4 * FRAME_WORDS, 3 * BEAT_BYTES};
  target = env.sb.accepted[END_A][0];
  fork
    send_stalled(lengths, number);
    begin
      damage_on_write(target, LANES, 1'b1, 400, ok);
      if (!ok) fail("the last row of the first packet was not found in B's RX buffer RAM");
      damage_on_write(target + 1, 0, 1'b1, 400, ok);
      if (!ok) fail("the first row of the second packet was not found in B's RX buffer RAM");
    end
  join
  edac_expected += 2;
  env.sb.loss.corrupt[payload_tag(END_A, 0, number, LANES)] = 1'b1;
  env.sb.loss.corrupt[payload_tag(END_A, 0, number + 1, 0)] = 1'b1;
  expect_outcome("sideband of a last row", END_A, 0, number, OUTCOME_ERROR_BEAT, BEAT_BYTES,
                 BEAT_BYTES);
  expect_outcome("sideband of the next first row", END_A, 0, number + 1, OUTCOME_ERROR_BEAT, 0, 0);
  expect_outcome("packet after the two sidebands", END_A, 0, number + 2, OUTCOME_INTACT,
                 lengths[2], lengths[2]);
  run_link(1000);
  credit_now(credit);
  $display("  with the sink stalled: credit %0d rows of %0d", credit, RX_REGION_ROWS - 1);

endtask

task automatic finish_rx_stall(input realtime start, input int edac_expected);
  counters_t ca;
  counters_t cb;

  // More traffic after the flushes, then every counter and outcome
  env.cfg.ready_percent = 60;
  env.cfg.length_min = 1;
  env.cfg.length_max = 1100;
  set_traffic(END_A, env.sb.accepted[END_A][0] + 40);
  finish_traffic("rx_stall", start);
  loss_counters(END_A, ca);
  loss_counters(END_B, cb);
  check_outcomes();
  expect_equal("end B EDAC_FAIL", cb.edac_fail, edac_expected);
  expect_equal("end B EDAC_CORRECT", cb.edac_correct, 0);
  expect_equal("packets missing at B", env.sb.loss.total_missing(END_A), 0);
  expect_no_link_errors("end A", ca);
  expect_no_link_errors("end B", cb);
  report_mismatches("uncorrectable RX rows with the user stalled");
endtask

// Reset of one domain alone: ports, first access after the reset, losses and their counts

bit port_check = 1'b0;
realtime accepted_time[ENDS][TB_MAX_VCS][int];
bit bcast_check = 1'b0;
bit mark_on_open[ENDS];
int open_marked[ENDS];
int bcast_open_cycles[ENDS];
bit sink_restart[ENDS];
bit sink_withdraw_ok[ENDS];
int link_reset_seen[ENDS];
realtime port_open_time[ENDS];
bit port_open_wait[ENDS];

for (genvar e = 0; e < ENDS; e++) begin : gen_loss_ports
  bit user_reset_q = 1'b0;
  always @(posedge user_clk[e]) begin
    if (port_check) begin
      // Ports of an end whose user domain is in reset, or whose link domain has been in reset
      // for four user cycles (the time to see it across the crossing), must be closed. The
      // link domain's reset is its registered one, a link cycle after the port.
      if (user_reset_q || link_reset_seen[e] >= 4) begin
        if (tx_tready[e] != '0)
          fail($sformatf("end %s: o_tx_tready %b while %s domain is in reset", end_name(e),
                         tx_tready[e], pick(user_reset_q, "the user", "the link")));
        if (rx_tvalid[e] != '0)
          fail($sformatf("end %s: o_rx_tvalid %b while %s domain is in reset", end_name(e),
                         rx_tvalid[e], pick(user_reset_q, "the user", "the link")));
      end
      if (bcast_check && user_reset_q && (bc_tx_ready[e] || bc_rx_valid[e])) begin
        if (bcast_open_cycles[e] == 0)
          $display("  end %s: broadcast port open in the user-domain reset at link cycle %0d (o_bc_tx_ready %0d, o_bc_rx_valid %0d)",
                   end_name(e), link_cycle, bc_tx_ready[e], bc_rx_valid[e]);
        bcast_open_cycles[e]++;
      end
      if (port_open_wait[e] && user_rst_n[e] && link_rst_n[e] &&
          ((tx_tready[e] & tx_tvalid[e]) != '0 || rx_tvalid[e] != '0)) begin
        port_open_time[e] = $realtime;
        port_open_wait[e] = 1'b0;
        if (mark_on_open[e]) mark_sent_before(1 - e, $realtime, open_marked[e]);
      end
    end
    user_reset_q = !user_rst_n[e];
    link_reset_seen[e] = gen_end[e].u_dut.link_rst_n ? 0 : link_reset_seen[e] + 1;
  end

  for (genvar v = 0; v < VCS; v++) begin : g_vc
    // Note when each packet's last beat is accepted
    always @(posedge user_clk[e]) begin
      if (tx_tvalid[e][v] && tx_tready[e][v] && tx_tlast[e][v] &&
          gen_end[e].gen_vc[v].u_source.packet != null)
        accepted_time[e][v][gen_end[e].gen_vc[v].u_source.packet.number] = $realtime;
    end

    // A source and sink in reset drop the packet they are in; withdrawals are allowed by reset
    always @(negedge user_clk[e]) begin
      if (sink_withdraw_ok[e]) gen_end[e].gen_vc[v].u_sink.held = 1'b0;
      if (sink_restart[e]) begin
        gen_end[e].gen_vc[v].u_sink.bytes.delete();
        gen_end[e].gen_vc[v].u_sink.beats = 0;
        if (gen_end[e].gen_vc[v].u_source.packet != null && gen_end[e].gen_vc[v].u_source.beat > 0)
        begin
          env.sb.loss.mark(e, v, gen_end[e].gen_vc[v].u_source.packet.number);
          gen_end[e].gen_vc[v].u_source.packet = null;
          gen_end[e].gen_vc[v].u_source.beat = 0;
          gen_end[e].gen_vc[v].u_source.o_tvalid = 1'b0;
        end
      end
    end
  end
end

// Counts of a reset are all made within this many link cycles after the ports open again
localparam int RESET_COUNT_CYCLES = 600;

// Packets of one end with a frame seen on its PHY port before a time
function automatic void mark_sent_before(input int source_end, input realtime limit,
                                         output int count);
  logic [31:0] tag;
  int frame_vc;
  int frame_no;
  count = 0;
  foreach (env.link.frames[source_end][i]) begin
    if (env.link.frames[source_end][i].bcast || env.link.frames[source_end][i].sof_time >= limit)
      continue;
    tag = env.link.frames[source_end][i].first_word;
    frame_vc = env.link.frames[source_end][i].vc;
    frame_no = frame_number(source_end, env.link.frames[source_end][i]);
    if (!env.sb.loss.lossable[source_end][frame_vc].exists(frame_no)) count++;
    env.sb.loss.mark(source_end, frame_vc, frame_no);
  end
  if (env.link.in_frame[source_end] && !env.link.current[source_end].bcast &&
      env.link.current[source_end].words > 0) begin
    tag = env.link.current[source_end].first_word;
    frame_vc = env.link.current[source_end].vc;
    frame_no = frame_number(source_end, env.link.current[source_end]);
    env.sb.loss.mark(source_end, frame_vc, frame_no);
  end
endfunction

// Packets of one end that a link reset of that end loses unless acknowledged, and the VCs
// the far end holds open. Rows sent from late_from on may not be decoded at the far end, and
// none is decoded after decode_end, its first loss of lock, so the open VCs are a range over
// where decoding stopped.
function automatic void sending_state(input int source_end, input realtime late_from,
                                      input realtime decode_end,
                                      input int ack_sure, input int ack_max,
                                      output int off_line, output int due_low,
                                      output int due_high, output int open_low,
                                      output int open_high);
  bit complete[TB_MAX_VCS][int];
  realtime cutoffs[$];
  int last_kind[TB_MAX_VCS];
  int open_vcs;
  int number;
  frame_record_t frame;
  cutoffs.push_back(late_from);
  foreach (env.link.frames[source_end][i]) begin
    frame = env.link.frames[source_end][i];
    if (frame.bcast || frame.broken || frame.end_kind < 1) continue;

    // The far end decodes no row after its first lane loses lock
    if (frame.end_time >= late_from &&
        frame.end_time + row_first_delay(source_end) < decode_end)
      cutoffs.push_back(frame.end_time + LINK_PERIOD / 2);
    if (frame.end_kind >= 2) complete[frame.vc][frame_number(source_end, frame)] = 1'b1;
  end

  // Open VCs for each point at which the far end may have stopped decoding
  open_low  = VCS;
  open_high = 0;
  foreach (cutoffs[c]) begin
    foreach (last_kind[v]) last_kind[v] = 2;
    foreach (env.link.frames[source_end][i]) begin
      frame = env.link.frames[source_end][i];
      if (frame.bcast || frame.broken || frame.end_kind < 1 || frame.end_time >= cutoffs[c])
        continue;
      last_kind[frame.vc] = frame.end_kind;
    end
    open_vcs = 0;
    for (int v = 0; v < VCS; v++) if (last_kind[v] == 1) open_vcs++;
    if (open_vcs < open_low) open_low = open_vcs;
    if (open_vcs > open_high) open_high = open_vcs;
  end

  // Every accepted packet whose end frame is not acknowledged counts, delivered or not, and
  // only those may be lost
  map_end_frames(source_end);
  off_line = 0;
  due_low  = 0;
  due_high = 0;
  for (int v = 0; v < VCS; v++) begin
    foreach (env.sb.expected[source_end][v][i])
    if (!complete[v].exists(env.sb.expected[source_end][v][i].number)) off_line++;
    for (int n = env.sb.accepted[source_end][v] - 1; n >= 0; n--) begin
      if (end_old(source_end, v, n)) break;
      if (!end_acked(source_end, v, n, ack_max)) due_low++;
      if (!end_acked(source_end, v, n, ack_sure)) begin
        due_high++;
        env.sb.loss.mark(source_end, v, n);
        $display("    end %s vc %0d packet %0d: end frame %s", end_name(source_end), v, n,
                 pick(end_index[v].exists(n), pick(end_acked(source_end, v, n, ack_max),
                                                  "sent, acknowledged only by a late ACK",
                                                  "sent, not acknowledged"), "not sent"));
      end
    end
  end
endfunction

// ACK and NACK rows each end sends, and when the lanes of each end go quiet and lose lock.
// The far transmitter applies the rows by the window rules, so A after a row is found by
// applying every kept row to the window held before the first of them. A link reset seen by
// the link model starts both again.
typedef struct {
  realtime sent;
  bit has_ack;
  int ack;
  bit has_nack;
  int nack;
  int recovery;
  int next_new;
} watch_row_t;

watch_row_t watch_rows[ENDS][$];
far_window_t watch_base[ENDS];
int watch_resets[ENDS];
realtime quiet_time[ENDS];
realtime lol_first[ENDS];
bit quiet_seen[ENDS];
bit lol_seen[ENDS];

// A after one more row, taking the highest slot of each kind as the transmitter does
function automatic far_window_t watch_take(input far_window_t window, input watch_row_t row);
  return window_row(window, row.has_ack, row.ack, row.has_nack, row.nack, row.recovery,
                    row.next_new);
endfunction

// Number a row carries for the receiver that sent it: its expected number
function automatic int watch_number(input watch_row_t row);
  return row.has_nack ? row.nack : row.ack;
endfunction

for (genvar e = 0; e < ENDS; e++) begin : gen_loss_watch
  always @(posedge link_clk) begin
    watch_row_t row;
    logic [31:0] word;
    if (env != null && env.link.resets[1-e] != watch_resets[e]) begin
      watch_resets[e] = env.link.resets[1-e];
      watch_rows[e].delete();
      watch_base[e] = '{0, 0};
    end
    row = '{default: 0};
    row.sent = $realtime;
    row.next_new = env != null ? env.link.next_new_seq[1-e] : 0;
    for (int l = 0; l < LANES; l++) begin
      word = phy_tx_data[e][l];
      if (phy_tx_quiet[e][l] === 1'b0 && phy_pd[e][l] === 1'b0 && phy_tx_k[e][l] == 4'b0001 &&
          crc8(word) == word[31:24]) begin
        if (word[7:0] == CODE_ACK) begin
          row.has_ack = 1'b1;
          row.ack = int'(word[13:8]);
        end
        if (word[7:0] == CODE_NACK) begin
          row.has_nack = 1'b1;
          row.nack = int'(word[13:8]);
          row.recovery = int'(word[19:16]);
        end
      end
      if (!quiet_seen[e] && phy_tx_quiet[e][l] !== 1'b0) begin
        quiet_seen[e] = 1'b1;
        quiet_time[e] = $realtime;
      end
      if (!lol_seen[e] && phy_rx_lol[e][l] === 1'b1) begin
        lol_seen[e] = 1'b1;
        lol_first[e] = $realtime;
      end
    end
    if (row.has_ack || row.has_nack) begin
      watch_rows[e].push_back(row);
      if (watch_rows[e].size() > 256) watch_base[e] = watch_take(watch_base[e],
                                                                 watch_rows[e].pop_front());
    end
  end
end

// Start watching for the quiet lanes of a reset and the loss of lock it causes
function automatic void watch_quiet();
  quiet_seen = '{default: 1'b0};
  lol_seen = '{default: 1'b0};
endfunction

// Destroy every ACK an end sends in its last cycles before a link reset, so that the far end
// takes exactly the ACKs sent before the hold and none falls in the 24 undecided cycles
localparam int ACK_HOLD_CYCLES = 64;

bit ack_hold[ENDS];
int ack_hold_hits[ENDS][TB_MAX_LANES];
realtime ack_held[ENDS][$];

for (genvar e = 0; e < ENDS; e++) begin : gen_ack_hold
  always @(posedge link_clk) begin
    int direction;
    direction = e == END_A ? AB : BA;
    if (ack_hold[e]) begin
      for (int l = 0; l < LANES; l++) begin
        if (u_link.hits[direction][l] != ack_hold_hits[e][l]) begin
          ack_hold_hits[e][l] = u_link.hits[direction][l];
          ack_held[e].push_back(u_link.hit_time[direction][l]);
        end
        if (u_link.fault_idle[direction][l]) u_link.silent_byte(direction, l, 2, KIND_ACK);
      end
    end
  end
end

task automatic start_ack_hold(input int sender);
  int direction;
  direction = sender == END_A ? AB : BA;
  for (int l = 0; l < LANES; l++) ack_hold_hits[sender][l] = u_link.hits[direction][l];
  ack_held[sender].delete();
  ack_hold[sender] = 1'b1;
endtask

// End the hold and forget the destroyed ACKs, which the far end never took
task automatic stop_ack_hold(input int sender);
  int direction;
  direction = sender == END_A ? AB : BA;
  ack_hold[sender] = 1'b0;
  for (int l = 0; l < LANES; l++) u_link.cancel(direction, l);
  run_link(3);
  for (int l = 0; l < LANES; l++)
  if (u_link.hits[direction][l] != ack_hold_hits[sender][l])
    ack_held[sender].push_back(u_link.hit_time[direction][l]);
  foreach (ack_held[sender][k]) begin
    for (int i = 0; i < watch_rows[sender].size(); i++) begin
      if (watch_rows[sender][i].has_ack &&
          watch_rows[sender][i].sent > ack_held[sender][k] - LINK_PERIOD / 2 &&
          watch_rows[sender][i].sent < ack_held[sender][k] + LINK_PERIOD / 2) begin
        watch_rows[sender][i].has_ack = 1'b0;
        if (!watch_rows[sender][i].has_nack) watch_rows[sender].delete(i);
        break;
      end
    end
  end
  $display("  %0d ACKs of end %s destroyed while held", ack_held[sender].size(), end_name(sender));
endtask

// An ACK whose row was complete at the taking end's PHY port this many cycles before that end's
// reset, or before its first lane lost lock at a reset of the far end, has been taken
localparam int ACK_TAKEN_CYCLES = 24;

// The channel model's register and the byte rotation of its receive port delay a word by up to
// two cycles beyond the latency and the lane's skew
localparam int PORT_CYCLES = 2;

// Latest and earliest arrival at the far end's PHY port of a row sent by one end
function automatic realtime row_complete_delay(input int sender);
  int direction;
  int skew_high;
  direction = sender == END_A ? AB : BA;
  skew_high = 0;
  for (int l = 0; l < LANES; l++)
    if (u_link.skew[direction][l] > skew_high) skew_high = u_link.skew[direction][l];
  return (CHANNEL_LATENCY + skew_high + PORT_CYCLES) * LINK_PERIOD;
endfunction

function automatic realtime row_first_delay(input int sender);
  int direction;
  int skew_low;
  direction = sender == END_A ? AB : BA;
  skew_low = MAX_SKEW;
  for (int l = 0; l < LANES; l++)
    if (u_link.skew[direction][l] < skew_low) skew_low = u_link.skew[direction][l];
  return (CHANNEL_LATENCY + skew_low) * LINK_PERIOD;
endfunction

// A of the far transmitter once it has taken every row of one end that was complete at its
// port by sure_limit, and once it has taken every row complete before max_limit and sent
// before the sender went quiet. Rows are taken in order, so any rows taken in between leave
// A between the two.
function automatic void acks_taken(input int sender, input realtime sure_limit,
                                   input realtime max_limit, output int ack_sure,
                                   output int ack_max);
  realtime complete;
  far_window_t window;
  window = watch_base[sender];
  ack_sure = -1;
  ack_max = -1;
  foreach (watch_rows[sender][i]) begin
    if (quiet_seen[sender] && watch_rows[sender][i].sent >= quiet_time[sender]) break;
    complete = watch_rows[sender][i].sent + row_complete_delay(sender);
    if (complete >= max_limit) break;
    window = watch_take(window, watch_rows[sender][i]);
    ack_max = window.ack;
    if (complete <= sure_limit) ack_sure = window.ack;
  end
  if (ack_sure < 0 || ack_max < 0)
    fail($sformatf("no ACK of end %s recorded before the reset", end_name(sender)));
endfunction

// Whether an ACK carrying the next expected number covers a frame of the transmitting end
function automatic bit frame_covered(input int tx_end, input int seq, input int ack);
  int outstanding;
  outstanding = (env.link.next_new_seq[tx_end] - ack + SEQ_COUNT) % SEQ_COUNT;
  return (seq - ack + SEQ_COUNT) % SEQ_COUNT >= outstanding;
endfunction

// Frame that ended each packet on the line, by position in the frame list. Packets of a VC end
// in order, so the k-th end frame of a VC ends its k-th packet. A replay of an end frame is
// skipped by its number, and a 1- to 3-byte packet that was already delivered, whose number the
// line does not show, is found as well.
int end_index[TB_MAX_VCS][int];

function automatic void map_end_frames(input int tx_end);
  bit ended[SEQ_COUNT];
  int count[TB_MAX_VCS];
  int base[TB_MAX_VCS];
  int number;
  frame_record_t frame;
  foreach (end_index[v]) end_index[v].delete();
  foreach (count[v]) begin
    count[v] = 0;
    base[v]  = 0;
  end
  foreach (ended[q]) ended[q] = 1'b0;
  foreach (env.link.frames[tx_end][i]) begin
    frame = env.link.frames[tx_end][i];
    if (frame.bcast) continue;
    if (!frame.replay) ended[frame.seq] = 1'b0;
    if (frame.broken || frame.end_kind < 2 || ended[frame.seq]) continue;
    ended[frame.seq] = 1'b1;
    number = frame_number(tx_end, frame);
    if (number >= 0 && !(frame.first && frame.words == 1)) base[frame.vc] = number - count[frame.vc];
    end_index[frame.vc][count[frame.vc]] = i;
    count[frame.vc]++;
  end

  // Number the end frames from the last one whose packet the line names
  for (int v = 0; v < VCS; v++) begin
    int by_position[int];
    by_position.delete();
    foreach (end_index[v][k]) by_position[k+base[v]] = end_index[v][k];
    end_index[v] = by_position;
  end
endfunction

// Whether the frame that ends a packet left before the last 40 frames on the line
function automatic bit end_old(input int tx_end, input int vc, input int number);
  return end_index[vc].exists(number) &&
      end_index[vc][number] < env.link.frames[tx_end].size() - 40;
endfunction

// Whether the frame that ends a packet is covered by an ACK. Frames older than the last 40 on
// the line are outside any window and acknowledged.
function automatic bit end_acked(input int tx_end, input int vc, input int number, input int ack);
  if (!end_index[vc].exists(number)) return 1'b0;
  return end_old(tx_end, vc, number) ||
      frame_covered(tx_end, env.link.frames[tx_end][end_index[vc][number]].seq, ack);
endfunction

// The far end's packets at its link restart: unacknowledged for certain, unacknowledged
// unless an ACK that arrived as the lanes went down was decoded, and partly sent
bit in_unacked[TB_MAX_VCS][int];
bit in_maybe[TB_MAX_VCS][int];
bit in_partial[TB_MAX_VCS][int];

function automatic void far_end_state(input int source_end, output int low, output int high);
  int last_number[TB_MAX_VCS];
  int last_kind[TB_MAX_VCS];
  int acker;
  int direction;
  int spread;
  int skew_low;
  int skew_high;
  int ack_all;
  int ack_sure;
  int outstanding_all;
  int outstanding_sure;
  int distance;
  int frame_vc;
  int frame_no;
  realtime sure_before;
  frame_record_t frame;
  acker = 1 - source_end;
  direction = acker == END_A ? AB : BA;
  skew_low = MAX_SKEW;
  skew_high = 0;
  for (int l = 0; l < LANES; l++) begin
    if (u_link.skew[direction][l] < skew_low) skew_low = u_link.skew[direction][l];
    if (u_link.skew[direction][l] > skew_high) skew_high = u_link.skew[direction][l];
  end
  spread = skew_high - skew_low;

  // ACKs of the resetting end: every one sent, and those whose row was complete in time
  sure_before = lol_first[source_end] - ACK_TAKEN_CYCLES * LINK_PERIOD -
      row_complete_delay(acker);
  acks_taken(acker, lol_first[source_end] - ACK_TAKEN_CYCLES * LINK_PERIOD, now() + 1.0,
             ack_sure, ack_all);
  $display("  end %s lanes quiet at link cycle %0d, end %s first loss of lock at %0d and first quiet lane at %0d, skew %0d to %0d",
           end_name(acker), link_cycles(0, quiet_time[acker]), end_name(source_end),
           link_cycles(0, lol_first[source_end]), link_cycles(0, quiet_time[source_end]), skew_low,
           skew_high);
  foreach (watch_rows[acker][i]) begin
    if (watch_rows[acker][i].sent < quiet_time[acker] - (spread + ACK_TAKEN_CYCLES + 48) * LINK_PERIOD)
      continue;
    if (watch_rows[acker][i].sent >= quiet_time[acker]) break;
    $display("    %s %0d sent by end %s at link cycle %0d%s",
             pick(watch_rows[acker][i].has_nack, "NACK", "ACK"), watch_number(watch_rows[acker][i]),
             end_name(acker), link_cycles(0, watch_rows[acker][i].sent),
             pick(watch_rows[acker][i].sent <= sure_before, "", ", may be lost in deskew"));
  end

  // Frames on the line past each ACK, and the last frame of each VC
  foreach (last_kind[v]) begin
    last_kind[v]   = 2;
    last_number[v] = -1;
  end
  outstanding_all = (env.link.next_new_seq[source_end] - ack_all + SEQ_COUNT) % SEQ_COUNT;
  outstanding_sure = (env.link.next_new_seq[source_end] - ack_sure + SEQ_COUNT) % SEQ_COUNT;
  foreach (env.link.frames[source_end][i]) begin
    frame = env.link.frames[source_end][i];
    if (frame.bcast || frame.words == 0) continue;
    frame_vc = frame.vc;
    frame_no = frame_number(source_end, frame);
    if (i >= env.link.frames[source_end].size() - 40) begin
      distance = (frame.seq - ack_all + SEQ_COUNT) % SEQ_COUNT;
      if (distance < outstanding_all) in_unacked[frame_vc][frame_no] = 1'b1;
      distance = (frame.seq - ack_sure + SEQ_COUNT) % SEQ_COUNT;
      if (distance < outstanding_sure && !in_unacked[frame_vc].exists(frame_no))
        in_maybe[frame_vc][frame_no] = 1'b1;
      if ((frame.seq - ack_sure + SEQ_COUNT) % SEQ_COUNT < outstanding_sure)
        $display("    end %s frame %0d: vc %0d packet %0d, %s%s, %0d words, SOF at %0d, end at %0d",
                 end_name(source_end), frame.seq, frame_vc, frame_no,
                 frame.end_kind == 1 ? "EOF" : frame.end_kind == 2 ? "EOP" :
                 frame.end_kind == 3 ? "EEP" : "no end", pick(frame.broken, ", cut on the line", ""),
                 frame.words, link_cycles(0, frame.sof_time), link_cycles(0, frame.end_time));
    end
    last_kind[frame_vc] = frame.broken ? -1 : frame.end_kind;
    last_number[frame_vc] = frame_no;
  end
  if (env.link.in_frame[source_end] && !env.link.current[source_end].bcast &&
      env.link.current[source_end].words > 0) begin
    frame = env.link.current[source_end];
    frame_vc = frame.vc;
    frame_no = frame_number(source_end, frame);
    last_kind[frame_vc] = -1;
    last_number[frame_vc] = frame_no;
    $display("    end %s frame %0d: vc %0d packet %0d, open when the lanes went quiet, SOF at %0d",
             end_name(source_end), frame.seq, frame_vc, frame_no, link_cycles(0, frame.sof_time));
  end
  for (int v = 0; v < VCS; v++) if (last_kind[v] < 2 && last_number[v] >= 0)
    in_partial[v][last_number[v]] = 1'b1;

  // Count each packet once: certain ones, then those that hang on the late ACKs
  low  = 0;
  high = 0;
  for (int v = 0; v < VCS; v++) begin
    foreach (in_unacked[v][n]) low++;
    foreach (in_partial[v][n]) if (!in_unacked[v].exists(n)) low++;
    foreach (in_maybe[v][n]) if (!in_partial[v].exists(n) && !in_unacked[v].exists(n)) high++;
  end
  high += low;
  $display("  end %s: ACK %0d decoded for certain, %0d at most; %0d to %0d packets due a count from the line",
           end_name(source_end), ack_sure, ack_all, low, high);
endfunction

// Packets of the far end that may have been taken for sending when its lanes went
// down, though none of their words reached the line: up to a retry window per VC
bit beyond[TB_MAX_VCS][int];

function automatic void mark_beyond_line(input int source_end);
  int last_seen;
  int marked;
  for (int v = 0; v < VCS; v++) begin
    last_seen = last_packet_sent(source_end, v);
    marked = 0;
    foreach (env.sb.expected[source_end][v][i]) begin
      if (env.sb.expected[source_end][v][i].number <= last_seen || marked >= 16) continue;
      beyond[v][env.sb.expected[source_end][v][i].number] = 1'b1;
      env.sb.loss.mark(source_end, v, env.sb.expected[source_end][v][i].number);
      marked++;
    end
  end
endfunction

// The far end's reasons apply to its own packets only; the resetting end's lost packets were
// all unacknowledged
int far_end_id;
bit user_case;

function automatic string loss_reason(input int source_end, input int v, input int n);
  if (user_case) return "cut by the user-domain reset";
  if (source_end != far_end_id) return "not acknowledged";
  if (in_unacked[v].exists(n)) return "unacknowledged";
  if (in_partial[v].exists(n)) return "partly sent";
  if (in_maybe[v].exists(n)) return "acknowledged only by an ACK that arrived as the lanes went down";
  if (beyond[v].exists(n)) return "never on the line";
  return "other";
endfunction

// Print each lost packet of one end with the reason the test allowed its loss
function automatic void print_losses(input int source_end);
  int v;
  int n;
  string reason;
  foreach (env.sb.loss.missing_set[source_end][vc]) begin
    foreach (env.sb.loss.missing_set[source_end][vc][number]) begin
      v = vc;
      n = number;
      reason = loss_reason(source_end, v, n);
      if (accepted_time[source_end][v].exists(n))
        reason = {reason, $sformatf(", last beat accepted at link cycle %0d",
                                    link_cycles(0, accepted_time[source_end][v][n]))};
      $display("    lost: packet %0d of end %s vc %0d, missing, %s", n, end_name(source_end), v,
               reason);
    end
  end
  foreach (env.sb.loss.outcome_kind[source_end][vc]) begin
    foreach (env.sb.loss.outcome_kind[source_end][vc][number]) begin
      v = vc;
      n = number;
      if (env.sb.loss.outcome_kind[source_end][v][n] == 0) continue;
      reason = loss_reason(source_end, v, n);
      $display("    lost: packet %0d of end %s vc %0d, ended in error after %0d bytes, %s", n,
               end_name(source_end), v, env.sb.loss.outcome_bytes[source_end][v][n], reason);
    end
  end
endfunction

function automatic int lost_beyond(input int source_end);
  int count = 0;
  for (int v = 0; v < VCS; v++) begin
    foreach (beyond[v][n]) begin
      if (env.sb.loss.missing_set[source_end][v].exists(n)) count++;
      else if (env.sb.loss.outcome_kind[source_end][v].exists(n) &&
               env.sb.loss.outcome_kind[source_end][v][n] != 0)
        count++;
    end
  end
  return count;
endfunction

// Queue an APB read so that the setup phase is seen in the first user cycle after a reset
task automatic queue_first_access(input int end_id, input logic [11:0] address,
                                  output apb_request_c request);
  request = new(1'b0, address, '0);
  env.apb_requests[end_id].push_back(request);
endtask

task automatic wait_request(input apb_request_c request, input string what);
  realtime start;
  start = now();
  while (!request.done) begin
    if (link_cycles(start, now()) > 2000) begin
      fail($sformatf("%s: APB access not completed in 2000 link cycles", what));
      return;
    end
    run_link(1);
  end
endtask

task automatic user_edge(input int end_id);
  if (end_id == END_A) @(posedge user_clk[END_A]);
  else @(posedge user_clk[END_B]);
endtask

task automatic user_negedge(input int end_id);
  if (end_id == END_A) @(negedge user_clk[END_A]);
  else @(negedge user_clk[END_B]);
endtask

// Broadcast messages left over from a loss window count as lost there
task automatic close_broadcast_window(output int lost[ENDS]);
  for (int e = 0; e < ENDS; e++) env.cfg.bc_messages[e] = env.sb.bc_sent[e];
  run_link(3000);
  for (int e = 0; e < ENDS; e++) begin
    lost[e] = bc_lost(e);
    env.sb.bc_expected[e].delete();
    env.sb.bc_skipped[e] = 0;
  end
endtask

// Packets of the far end that the resetting end's receive buffer holds for certain (a frame
// covered by its last ACK) or may hold (a frame whose rows can have arrived before the reset)
bit stored_sure[TB_MAX_VCS][int];
bit stored_maybe[TB_MAX_VCS][int];

function automatic void receive_state(input int receiver, input realtime reset_time);
  int sender;
  int ack;
  int number;
  frame_record_t frame;
  sender = 1 - receiver;
  foreach (stored_sure[v]) begin
    stored_sure[v].delete();
    stored_maybe[v].delete();
  end
  ack = -1;
  foreach (watch_rows[receiver][i]) begin
    if (watch_rows[receiver][i].sent >= reset_time) break;
    ack = watch_number(watch_rows[receiver][i]);
  end
  if (ack < 0) fail($sformatf("no ACK of end %s recorded before its reset", end_name(receiver)));
  foreach (env.link.frames[sender][i]) begin
    frame = env.link.frames[sender][i];
    if (frame.bcast || frame.words == 0) continue;
    number = frame_number(sender, frame);
    if ((i < env.link.frames[sender].size() - 40 || frame_covered(sender, frame.seq, ack)) &&
        !frame.broken && frame.end_kind >= 1)
      stored_sure[frame.vc][number] = 1'b1;
    else if (frame.end_kind >= 1 &&
             frame.end_time + row_complete_delay(sender) - PORT_CYCLES * LINK_PERIOD < reset_time)
      stored_maybe[frame.vc][number] = 1'b1;
  end
  $display("  end %s: last ACK before its reset %0d", end_name(receiver), ack);
endfunction

function automatic bit lost_packet(input int source_end, input int vc, input int number);
  if (env.sb.loss.missing_set[source_end][vc].exists(number)) return 1'b1;
  return env.sb.loss.outcome_kind[source_end][vc].exists(number) &&
      env.sb.loss.outcome_kind[source_end][vc][number] != 0;
endfunction

function automatic bit error_ended(input int source_end, input int vc, input int number);
  return env.sb.loss.outcome_kind[source_end][vc].exists(number) &&
      env.sb.loss.outcome_kind[source_end][vc][number] != 0;
endfunction

// Lost packets of the far end against the resetting end's DROP_RX_RESET: partly delivered or
// held for certain, and those that may have been held. A lost packet that neither end's rule
// names is reported.
function automatic void receive_losses(input int source_end, output int low, output int high,
                                       output int uncovered);
  low = 0;
  high = 0;
  uncovered = 0;
  for (int v = 0; v < VCS; v++) begin
    for (int n = 0; n < env.sb.accepted[source_end][v]; n++) begin
      if (!lost_packet(source_end, v, n)) continue;
      if (error_ended(source_end, v, n) || stored_sure[v].exists(n)) low++;
      if (error_ended(source_end, v, n) || stored_sure[v].exists(n) || stored_maybe[v].exists(n))
        high++;
      else if (!in_unacked[v].exists(n) && !in_partial[v].exists(n) && !in_maybe[v].exists(n) &&
               !beyond[v].exists(n)) begin
        uncovered++;
        $display("    lost with no counter: packet %0d of end %s vc %0d", n, end_name(source_end),
                 v);
      end
    end
  end
endfunction

// Frames on the line of the packets of one end that were lost
function automatic void print_lost_frames(input int source_end);
  frame_record_t frame;
  int number;
  foreach (env.link.frames[source_end][i]) begin
    frame = env.link.frames[source_end][i];
    if (frame.bcast || frame.words == 0) continue;
    number = frame_number(source_end, frame);
    if (number < 0 || !lost_packet(source_end, frame.vc, number)) continue;
    $display("    end %s frame %0d: vc %0d packet %0d%s, %s, %0d words, SOF at %0d, end at %0d",
             end_name(source_end), frame.seq, frame.vc, number, pick(frame.first, ", first", ""),
             frame.end_kind == 1 ? "EOF" : frame.end_kind == 2 ? "EOP" :
             frame.end_kind == 3 ? "EEP" : "no end", frame.words, link_cycles(0, frame.sof_time),
             link_cycles(0, frame.end_time));
  end
endfunction

// A user-domain reset may lose only the packet open at each transmit port and the three
// packets accepted last before it
int last_before_reset[ENDS][TB_MAX_VCS];

function automatic void mark_user_tx(input int source_end);
  int marked;
  int number;
  for (int v = 0; v < VCS; v++) begin
    last_before_reset[source_end][v] = env.sb.accepted[source_end][v] - 1;
    marked = 0;
    for (int i = env.sb.expected[source_end][v].size() - 1; i >= 0 && marked < 3; i--) begin
      number = env.sb.expected[source_end][v][i].number;
      if (!accepted_time[source_end][v].exists(number)) continue;
      env.sb.loss.mark(source_end, v, number);
      marked++;
    end
  end
endfunction

// Lost packets of each transmit VC must be the last ones accepted before the reset
function automatic void check_lost_suffix(input int source_end);
  int first_lost;
  for (int v = 0; v < VCS; v++) begin
    first_lost = -1;
    for (int n = 0; n <= last_before_reset[source_end][v]; n++) begin
      if (lost_packet(source_end, v, n)) begin
        if (first_lost < 0) first_lost = n;
      end else if (first_lost >= 0) begin
        env.mismatches.push_back($sformatf(
                                 "end %s vc %0d: packet %0d delivered whole after packet %0d was lost",
                                 end_name(source_end), v, n, first_lost));
        break;
      end
    end
  end
endfunction

// Continuation frames of the packets emptied by a user-domain reset of the receiver: frames
// that reached it after its port opened must count, and frames accepted after the reset ended
// may count
localparam int ACCEPT_CYCLES = 64;

function automatic void continuation_range(input int receiver, input realtime released,
                                           input realtime opened, output int low,
                                           output int high);
  int sender;
  int number;
  frame_record_t frame;
  sender = 1 - receiver;
  low = 0;
  high = 0;
  foreach (env.link.frames[sender][i]) begin
    frame = env.link.frames[sender][i];
    if (frame.bcast || frame.replay || frame.first || frame.words == 0) continue;
    number = frame_number(sender, frame);
    if (number < 0 || !lost_packet(sender, frame.vc, number)) continue;
    if (frame.sof_time + row_first_delay(sender) >= opened) low++;
    if (frame.end_time + row_complete_delay(sender) + ACCEPT_CYCLES * LINK_PERIOD > released)
      high++;
  end
endfunction

// Reset one domain of one end in mid-traffic and check everything the specification says
task automatic loss_reset_case(input bit link_domain, input int reset_end, input bit mid_frame,
                               input bit far_check);
  int other;
  int setup_edge;
  int off_line;
  int own_low;
  int own_high;
  int own_ack_sure;
  int own_ack_max;
  int rx_low;
  int rx_high;
  int uncovered;
  int continuation_low;
  int continuation_high;
  int open_low;
  int open_high;
  int due_low;
  int due_high;
  int count;
  int window_lost[ENDS];
  int lost[ENDS];
  int waited;
  longint cycles_taken;
  realtime start;
  realtime asserted;
  realtime released;
  apb_request_c during;
  apb_request_c first;
  apb_request_c second;
  counters_t c[ENDS];
  counters_t early[ENDS];
  expected_t expected[ENDS];
  string domain;
  bit hold;
  bcast_check = $test$plusargs("BROADCAST");
  other = 1 - reset_end;
  far_end_id = other;
  user_case = !link_domain;
  domain = link_domain ? "link" : "user";
  test_rng = new(env.cfg.seed, 32'h504);
  due_low = 0;
  due_high = 0;
  bring_up();
  env.sb.loss = new(LANES);
  clear_all_counters();
  start = now();
  env.cfg.length_min = 1;
  env.cfg.length_max = 1100;
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 80;
  env.cfg.bc_gap_percent = 90;
  env.cfg.bc_messages[END_A] = bcast_check ? 1000000 : 0;
  env.cfg.bc_messages[END_B] = bcast_check ? 1000000 : 0;
  bcast_open_cycles = '{0, 0};
  set_traffic(END_A, -1);
  set_traffic(END_B, -1);
  port_check = 1'b1;

  // A shadow value that a user-domain reset must clear
  if (!link_domain) apb_write(reset_end, 12'h030, 32'd99);
  run_link(2500 + test_rng.below(1500));
  hold = link_domain && !$test$plusargs("NO_ACK_HOLD");
  if (hold) begin
    start_ack_hold(reset_end);
    run_link(ACK_HOLD_CYCLES);
  end
  if (mid_frame) begin
    waited = 0;
    while (!(env.link.in_frame[reset_end] && env.link.in_frame[other] &&
             env.link.current[reset_end].words > 2 && !env.link.current[reset_end].bcast &&
             !env.link.current[other].bcast) &&
           waited < 5000) begin
      run_link(1);
      waited++;
    end
    if (waited >= 5000) fail("no cycle found with both ends in the middle of a frame");
    $display("  both ends in mid-frame at link cycle %0d: %s frame %0d of vc %0d after %0d words, %s frame %0d of vc %0d",
             link_cycle, end_name(reset_end), env.link.current[reset_end].seq,
             env.link.current[reset_end].vc, env.link.current[reset_end].words, end_name(other),
             env.link.current[other].seq, env.link.current[other].vc);
  end

  $display("phase: %s domain reset of end %s at link cycle %0d", domain, end_name(reset_end),
           link_cycle);
  sink_withdraw_ok[reset_end] = 1'b1;
  if (link_domain) begin
    enable_checks(1'b0);
    watch_quiet();
    assert_link_reset(reset_end);
    asserted = now();
    run_link(2);

    // A link register read while the link domain is in reset completes with an error
    queue_first_access(reset_end, REG_RETRY, during);
    wait_request(during, "read during the link reset");
    $display("  RETRY read during the link reset: pslverr %0d, data %08x", during.slverr,
             during.rdata);
    if (!during.slverr || during.rdata != 0)
      env.mismatches.push_back($sformatf(
                               "read of RETRY during the link reset: pslverr %0d, data %08x, expected pslverr and zero",
                               during.slverr,
                               during.rdata
                               ));

    // The far end loses the lanes and stops sending
    waited = 0;
    while (env.link.quiet_now[other] != 8'((1 << LANES) - 1) && waited < 3000) begin
      run_link(1);
      waited++;
    end
    if (waited >= 3000)
      fail($sformatf(
           "end %s kept sending 3000 link cycles after the far end reset", end_name(other)));
    $display("  end %s quiet after %0d link cycles", end_name(other), waited);
    if (hold) stop_ack_hold(reset_end);
    if (!quiet_seen[reset_end] || !lol_seen[other])
      fail($sformatf("no quiet lane seen at end %s or no loss of lock at end %s after the reset",
                     end_name(reset_end), end_name(other)));
    number_short_frames(reset_end);
    number_short_frames(other);
    far_end_state(other, due_low, due_high);

    // What the resetting end had not seen acknowledged, and what the far end holds open. The
    // reset is sampled at the edge after it is driven.
    acks_taken(other, asserted + LINK_PERIOD - ACK_TAKEN_CYCLES * LINK_PERIOD,
               asserted + LINK_PERIOD, own_ack_sure, own_ack_max);
    $display("  end %s: ACK %0d taken for certain, %0d at most", end_name(reset_end), own_ack_sure,
             own_ack_max);
    sending_state(reset_end,
                  lol_first[other] - ACK_TAKEN_CYCLES * LINK_PERIOD - row_complete_delay(reset_end),
                  lol_first[other],
                  own_ack_sure, own_ack_max, off_line, own_low, own_high, open_low, open_high);
    $display("  end %s: %0d accepted packets not sent to their end word, %0d to %0d not acknowledged, %0d to %0d VCs open at end %s",
             end_name(reset_end), off_line, own_low, own_high, open_low, open_high,
             end_name(other));
    receive_state(reset_end, asserted + LINK_PERIOD);
    mark_sent_before(other, now(), count);
    mark_beyond_line(other);
    env.link.reset(reset_end);
    env.link.reset(other);

    // Release with a read of a link register in the first user cycle after the reset
    // The port is released at a link edge where the user clock is high, so the next user edge
    // is a falling one. The read queued there is driven at the first rising edge that sees the
    // port high and sampled as a setup phase at the second. Without this choice a user edge can
    // fall between the release and the queue, which pushes the setup phase to the third.
    while (link_cycles(asserted, now()) < 150) run_link(1);
    do @(posedge link_clk); while (user_clk[reset_end] !== 1'b1);
    link_rst_n[reset_end] <= 1'b1;
    user_negedge(reset_end);
    queue_first_access(reset_end, REG_LINK_STATUS, first);
    released = now();

    // Count the user edges up to the sampled setup phase
    setup_edge = 0;
    do begin
      user_edge(reset_end);
      setup_edge++;
    end while (!(apb_psel[reset_end] && !apb_penable[reset_end]) && setup_edge < 4);
    if (setup_edge != 2)
      env.mismatches.push_back($sformatf(
                               "setup phase of the first read after the link reset sampled at user edge %0d, expected 2",
                               setup_edge
                               ));
    port_open_wait[reset_end] = 1'b1;
    wait_request(first, "first read after the link reset");
    $display("  LINK_STATUS read in the first user cycle after the link reset: pslverr %0d, data %08x",
             first.slverr, first.rdata);
    if (first.slverr)
      env.mismatches.push_back(
          "read of LINK_STATUS in the first cycle after the link reset returned pslverr");
    wait_link_up(20000, cycles_taken);
    $display("  link up again %0d link cycles after the reset ended", link_cycles(released, now()));
  end else begin
    // A beat can still move at the edge that samples the reset, so the source and sink drop
    // their packets only after it
    assert_user_reset(reset_end);
    asserted = now();
    user_edge(reset_end);
    user_negedge(reset_end);
    mark_user_tx(reset_end);
    mark_sent_before(other, now(), count);
    mark_on_open[reset_end] = 1'b1;
    sink_restart[reset_end] = 1'b1;
    repeat (19) user_edge(reset_end);

    // Release, then read ID and a shadow register with a setup phase in the first cycle in
    // which the logic is out of reset, one cycle after the port
    user_negedge(reset_end);
    user_edge(reset_end);
    user_rst_n[reset_end] <= 1'b1;
    released = now();
    user_negedge(reset_end);
    queue_first_access(reset_end, REG_ID, first);
    queue_first_access(reset_end, 12'h030, second);
    sink_restart[reset_end] = 1'b0;
    port_open_wait[reset_end] = 1'b1;
    wait_request(first, "first read after the user reset");
    wait_request(second, "second read after the user reset");
    $display("  reads in the first user cycles after the reset: ID %08x pslverr %0d, SLOT_CFG %0d",
             first.rdata, first.slverr, second.rdata);
    if (first.slverr || first.rdata != 32'h4C44_4701)
      env.mismatches.push_back($sformatf(
                               "ID read in the first cycle after the user reset gave %08x, pslverr %0d",
                               first.rdata,
                               first.slverr
                               ));
    if (second.rdata != 64)
      env.mismatches.push_back($sformatf(
                               "SLOT_CFG reads %0d after the user reset, reset value 64", second.rdata
                               ));
  end

  // Ports open again: packets accepted from here on must all arrive
  waited = 0;
  while (port_open_wait[reset_end] && waited < 20000) begin
    run_link(1);
    waited++;
  end
  if (port_open_wait[reset_end])
    fail($sformatf(
         "end %s moved no AXI beat within 20000 link cycles after the reset",
         end_name(
             reset_end
         )
         ));
  mark_on_open[reset_end] = 1'b0;
  $display("  ports of end %s open %0d link cycles after the reset ended",
           end_name(reset_end), link_cycles(released, port_open_time[reset_end]));

  // Every count of the reset is made within 600 link cycles after the ports open
  while (link_cycles(port_open_time[reset_end], now()) < RESET_COUNT_CYCLES) run_link(1);
  loss_counters(reset_end, early[reset_end]);
  sink_withdraw_ok[reset_end] = 1'b0;
  if (link_domain) enable_checks(1'b1);
  report_mismatches("accesses around the reset");

  // Counters of the window, once every loss has been counted
  run_link(4000);
  close_broadcast_window(window_lost);
  $display("  broadcast messages lost in the reset window: %0d from A, %0d from B",
           window_lost[END_A], window_lost[END_B]);
  loss_counters(END_A, c[END_A]);
  loss_counters(END_B, c[END_B]);

  // Traffic after the window, with broadcast on a clean slate
  for (int e = 0; e < ENDS; e++) env.cfg.bc_messages[e] = env.sb.bc_sent[e] + (bcast_check ? 40 : 0);
  clear_all_counters();
  run_link(2000);
  finish_traffic($sformatf("%s reset of %s", domain, end_name(reset_end)), start);
  settle_broadcast(lost);
  port_check = 1'b0;
  for (int e = 0; e < ENDS; e++) begin
    $display(
        "  %s to %s: %0d packets missing, %0d ended with an error end, %0d in the window arrived intact",
        end_name(e), end_name(1 - e), env.sb.loss.total_missing(e),
        env.sb.loss.total_error_ended(e), env.sb.loss.intact_marked[e][0] +
        env.sb.loss.intact_marked[e][1] + env.sb.loss.intact_marked[e][2] +
        env.sb.loss.intact_marked[e][3]);
    expect_equal($sformatf("broadcast messages lost after the window, %s to %s", end_name(e),
                           end_name(1 - e)), lost[e], 0);
  end

  // Losses against their counted causes. Every lane of the far end loses lock once.
  expect_equal($sformatf("end %s DROP_TX_RESET %0d cycles after its ports opened",
                         end_name(reset_end), RESET_COUNT_CYCLES), early[reset_end].drop_tx_reset,
               c[reset_end].drop_tx_reset);
  expect_equal($sformatf("end %s DROP_RX_RESET %0d cycles after its ports opened",
                         end_name(reset_end), RESET_COUNT_CYCLES), early[reset_end].drop_rx_reset,
               c[reset_end].drop_rx_reset);
  if (link_domain) begin
    for (int l = 0; l < LANES; l++) begin
      expect_equal($sformatf("end %s LANE_DISCONNECT[%0d]", end_name(other), l),
                   c[other].lane_disconnect[l], 1);
      expect_equal($sformatf("end %s LANE_DISCONNECT[%0d]", end_name(reset_end), l),
                   c[reset_end].lane_disconnect[l], 0);
    end
    expect_range($sformatf("end %s DROP_TX_RESET", end_name(reset_end)),
                 c[reset_end].drop_tx_reset, own_low, own_high);
    expect_range($sformatf("packets of end %s missing or ended in error", end_name(reset_end)),
                 env.sb.loss.total_missing(reset_end) + env.sb.loss.total_error_ended(reset_end),
                 off_line, own_high);
    expect_equal($sformatf("end %s DROP_RX_RESET", end_name(other)), c[other].drop_rx_reset,
                 env.sb.loss.total_error_ended(reset_end));
    expect_range($sformatf("packets of end %s ended in error", end_name(reset_end)),
                 env.sb.loss.total_error_ended(reset_end), open_low, open_high);
    $display("  end %s: %0d packets never on the line were lost", end_name(other),
             lost_beyond(other));
    print_losses(END_A);
    print_losses(END_B);
    receive_losses(other, rx_low, rx_high, uncovered);
    $display("  end %s: %0d to %0d lost packets of end %s held in its receive buffer",
             end_name(reset_end), rx_low, rx_high, end_name(other));
    expect_range($sformatf("end %s DROP_RX_RESET", end_name(reset_end)),
                 c[reset_end].drop_rx_reset, rx_low, rx_high);
    expect_equal($sformatf("packets of end %s lost with no counter", end_name(other)), uncovered,
                 0);
    if (hold && due_low != due_high)
      env.mismatches.push_back($sformatf(
                               "end %s: an ACK of end %s escaped the hold, so its DROP_TX_RESET is %0d to %0d, not one value",
                               end_name(other), end_name(reset_end), due_low + lost_beyond(other),
                               due_high + lost_beyond(other)));
    expect_range($sformatf("end %s DROP_TX_RESET", end_name(other)), c[other].drop_tx_reset,
                 due_low + lost_beyond(other), due_high + lost_beyond(other));
  end else begin
    number_short_frames(other);
    continuation_range(reset_end, released, port_open_time[reset_end], continuation_low,
                       continuation_high);
    check_lost_suffix(reset_end);
    foreach (env.link.frames[reset_end][i])
    if (env.link.frames[reset_end][i].end_kind == 3)
      $display("  end %s frame %0d: vc %0d ends with EEP at link cycle %0d, %0d after the ports opened",
               end_name(reset_end), env.link.frames[reset_end][i].seq,
               env.link.frames[reset_end][i].vc,
               link_cycles(0, env.link.frames[reset_end][i].end_time),
               link_cycles(port_open_time[reset_end], env.link.frames[reset_end][i].end_time));
    $display("  end %s: %0d to %0d continuation frames of the emptied packets", end_name(reset_end),
             continuation_low, continuation_high);
    print_losses(END_A);
    print_losses(END_B);
    print_lost_frames(other);
    $display("  user reset of end %s from link cycle %0d to %0d, ports open at %0d",
             end_name(reset_end), link_cycles(0, asserted), link_cycles(0, released),
             link_cycles(0, port_open_time[reset_end]));
    expect_equal($sformatf("end %s DROP_TX_RESET", end_name(reset_end)),
                 c[reset_end].drop_tx_reset,
                 env.sb.loss.total_missing(reset_end) + env.sb.loss.total_error_ended(reset_end));
    expect_equal($sformatf("end %s DROP_RX_RESET", end_name(reset_end)),
                 c[reset_end].drop_rx_reset,
                 env.sb.loss.total_missing(other) + env.sb.loss.total_error_ended(other));
    expect_range($sformatf("end %s DROP_CONTINUATION", end_name(reset_end)),
                 c[reset_end].drop_continuation, continuation_low, continuation_high);
    expect_equal($sformatf("end %s DROP_TX_RESET", end_name(other)), c[other].drop_tx_reset, 0);
    expect_equal($sformatf("end %s DROP_RX_RESET", end_name(other)), c[other].drop_rx_reset, 0);
    expect_equal($sformatf("end %s DROP_CONTINUATION", end_name(other)),
                 c[other].drop_continuation, 0);
    for (int e = 0; e < ENDS; e++) begin
      expect_no_link_errors($sformatf("end %s", end_name(e)), c[e]);
      expect_equal($sformatf("end %s RETRY", end_name(e)), c[e].retry, 0);
      expect_equal($sformatf("end %s CRC16_ERR", end_name(e)), c[e].crc16, 0);
      expect_equal($sformatf("end %s EDAC_FAIL", end_name(e)), c[e].edac_fail, 0);
    end
  end
  for (int e = 0; e < ENDS; e++)
    expect_equal($sformatf("cycles with end %s's broadcast port open in its user-domain reset",
                           end_name(e)), bcast_open_cycles[e], 0);
  report_mismatches("losses and their counts");
  expected[END_A] = clean_expectation();
  expected[END_B] = clean_expectation();
  check_both(expected[END_A], expected[END_B]);
endtask

// Beats of the packet that the VC 0 source of one end is sending, or -1 for another packet
function automatic int source_beats(input int source_end, input int number);
  if (source_end == END_A) begin
    if (gen_end[END_A].gen_vc[0].u_source.packet == null ||
        gen_end[END_A].gen_vc[0].u_source.packet.number != number)
      return -1;
    return gen_end[END_A].gen_vc[0].u_source.beat;
  end
  if (gen_end[END_B].gen_vc[0].u_source.packet == null ||
      gen_end[END_B].gen_vc[0].u_source.packet.number != number)
    return -1;
  return gen_end[END_B].gen_vc[0].u_source.beat;
endfunction

// Frames of a VC 0 packet that ended on the sender's line with EOF
function automatic int eof_frames_sent(input int source_end, input int number);
  int count = 0;
  foreach (env.link.frames[source_end][i]) begin
    if (env.link.frames[source_end][i].bcast || env.link.frames[source_end][i].vc != 0 ||
        env.link.frames[source_end][i].replay || env.link.frames[source_end][i].end_kind != 1)
      continue;
    if (frame_number(source_end, env.link.frames[source_end][i]) == number) count++;
  end
  return count;
endfunction

// Latest frame on the sender's line, from a given frame on, that ends a VC 0 packet with EOP
// after its first frames. A frame of one word does not name its packet when it holds 1 to 3
// bytes, so the frames before the packet are left out instead.
function automatic bit end_frame_sent(input int source_end, input int number, input int first_id,
                                      output frame_record_t frame);
  for (int i = env.link.frames[source_end].size() - 1;
       i >= 0 && i >= env.link.frames[source_end].size() - 4; i--) begin
    frame = env.link.frames[source_end][i];
    if (frame.id >= first_id && !frame.bcast && !frame.replay && !frame.first && frame.vc == 0 &&
        frame.end_kind == 2 && (frame.words == 1 || frame_number(source_end, frame) == number))
      return 1'b1;
  end
  return 1'b0;
endfunction

// Continuation frames after a user-domain reset of the receiver in the middle of a packet
task automatic loss_continuation_case(input int reset_end);
  int sender;
  int number;
  int frames;
  int frames_before;
  int frame_bytes;
  int waited;
  int continuation;
  bit sink_running;
  realtime start;
  counters_t c[ENDS];
  sender = 1 - reset_end;
  test_rng = new(env.cfg.seed, 32'h505);
  bring_up();
  env.sb.loss = new(LANES);
  start = now();
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 100;
  port_check = 1'b1;

  for (int round = 0; round < 2; round++) begin
    clear_all_counters();

    // Pick a packet of four frames, cut by the reset after its first or first two frames
    frames_before = 1 + round;
    sink_running = round == 1;
    frame_bytes = 4 * env.link.frame_limit[sender];
    frames = 4;
    env.cfg.length_min = frames * frame_bytes - 1 - test_rng.below(BEAT_BYTES);
    env.cfg.length_max = env.cfg.length_min;
    env.cfg.ready_percent = sink_running ? 100 : 0;
    number = env.sb.accepted[sender][0];
    $display("phase: packet %0d of end %s vc 0 (%0d bytes, %0d frames), user-domain reset of end %s after %0d frames, sink %s",
             number, end_name(sender), env.cfg.length_min, frames, end_name(reset_end),
             frames_before, pick(sink_running, "running", "stalled"));
    env.cfg.packets[sender][0] = number + 2;

    // Hold the source one beat past the frames that go before the reset
    waited = 0;
    while (source_beats(sender, number) < frames_before * frame_bytes / BEAT_BYTES + 1 &&
           waited < 20000) begin
      user_negedge(sender);
      waited++;
    end
    if (waited >= 20000) fail("the source did not reach the cut point of its packet");
    env.cfg.pause[sender] = 1'b1;

    // Wait until those frames have crossed the channel and been stored
    waited = 0;
    while (eof_frames_sent(sender, number) < frames_before && waited < 5000) begin
      run_link(1);
      waited++;
    end
    if (waited >= 5000)
      fail($sformatf("end %s sent fewer than %0d frames of packet %0d", end_name(sender),
                     frames_before, number));
    run_link(CHANNEL_LATENCY + MAX_SKEW + 200);
    if (eof_frames_sent(sender, number) != frames_before)
      fail($sformatf("end %s sent %0d frames of packet %0d with its source held after %0d",
                     end_name(sender), eof_frames_sent(sender, number), number, frames_before));

    // Reset the receiver's user domain, whose sink drops the part it holds
    $display("  user-domain reset of end %s at link cycle %0d", end_name(reset_end), link_cycle);
    env.sb.loss.mark(sender, 0, number);
    sink_withdraw_ok[reset_end] = 1'b1;
    assert_user_reset(reset_end);
    user_edge(reset_end);
    user_negedge(reset_end);
    sink_restart[reset_end] = 1'b1;
    repeat (19) user_edge(reset_end);
    user_rst_n[reset_end] <= 1'b1;
    user_negedge(reset_end);
    sink_restart[reset_end] = 1'b0;
    run_link(100);
    sink_withdraw_ok[reset_end] = 1'b0;

    // The rest of the packet arrives with no first frame, and the next packet is delivered
    env.cfg.ready_percent = 100;
    env.cfg.pause[sender] = 1'b0;
    wait_delivered($sformatf("round %0d", round));
    run_link(500);
    continuation = frames - frames_before;
    for (int e = 0; e < ENDS; e++) loss_counters(e, c[e]);
    expect_equal($sformatf("end %s DROP_CONTINUATION", end_name(reset_end)),
                 c[reset_end].drop_continuation, continuation);
    expect_equal($sformatf("end %s DROP_CONTINUATION", end_name(sender)),
                 c[sender].drop_continuation, 0);
    for (int e = 0; e < ENDS; e++)
      expect_equal($sformatf("end %s DROP_TX_RESET", end_name(e)), c[e].drop_tx_reset, 0);
    expect_equal($sformatf("end %s DROP_RX_RESET", end_name(sender)), c[sender].drop_rx_reset, 0);
    expect_equal($sformatf("end %s DROP_RX_RESET", end_name(reset_end)),
                 c[reset_end].drop_rx_reset, 1);
    expect_equal($sformatf("packets of end %s missing", end_name(sender)),
                 env.sb.loss.total_missing(sender), round + 1);
    expect_equal($sformatf("packets of end %s ended in error", end_name(sender)),
                 env.sb.loss.total_error_ended(sender), 0);
    for (int e = 0; e < ENDS; e++) begin
      expect_no_link_errors($sformatf("end %s", end_name(e)), c[e]);
      expect_equal($sformatf("end %s RETRY", end_name(e)), c[e].retry, 0);
      expect_equal($sformatf("end %s CRC16_ERR", end_name(e)), c[e].crc16, 0);
      expect_equal($sformatf("end %s EDAC_CORRECT", end_name(e)), c[e].edac_correct, 0);
      expect_equal($sformatf("end %s EDAC_FAIL", end_name(e)), c[e].edac_fail, 0);
      expect_equal($sformatf("end %s BCAST_DROP", end_name(e)), c[e].bcast_drop, 0);
    end
    report_mismatches($sformatf("continuation frames, round %0d", round));
  end
  port_check = 1'b0;
  finish_traffic("continuation frames", start);
endtask

// FCT_REFRESH at its reset value
localparam int FCT_REFRESH_RESET = 256;

// The end frame of a packet cut by a user-domain reset of the receiver
// With the receiver's sink stalled, a filler packet of one frame takes whatever the
// receiver's port holds back, and the sender then sends a packet whose first frames use the
// credit it has left, so that its end frame, of 1 to 8 words, waits. The sink then runs, and
// the end frame reaches the receiver's PHY port a swept number of link cycles after edge E of
// a reset of the receiver's user domain, held for a swept number of user cycles. Nothing of the
// packet may come out after the reset, and it counts once in DROP_RX_RESET. Its end frame
// counts in DROP_CONTINUATION unless it was emptied with the first frames, which the
// specification allows for a frame taken after the reset ends and before the port opens.
task automatic loss_tail_case(input int reset_end);
  int sender;
  int number;
  int frame_bytes;
  int frame_rows;
  int frames_before;
  int credit;
  int first_id;
  int tail_bytes;
  int offset_low;
  int offset_high;
  int hold_low;
  int hold_high;
  int rounds;
  int dropped;
  int emptied_whole;
  int waited;
  bit found;
  realtime arrival;
  realtime target;
  realtime edge_e;
  realtime start;
  frame_record_t frame;
  counters_t c;
  sender = 1 - reset_end;
  if (!$value$plusargs("OFFSET_LOW=%d", offset_low)) offset_low = 7;
  if (!$value$plusargs("OFFSET_HIGH=%d", offset_high)) offset_high = 21;
  if (!$value$plusargs("HOLD_LOW=%d", hold_low)) hold_low = 4;
  if (!$value$plusargs("HOLD_HIGH=%d", hold_high)) hold_high = 12;
  test_rng = new(env.cfg.seed, 32'h507);
  bring_up();
  env.sb.loss = new(LANES);
  start = now();
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 100;
  port_check = 1'b1;
  frame_bytes = 4 * env.link.frame_limit[sender];
  frame_rows = env.link.frame_limit[sender] / LANES;
  rounds = 0;
  dropped = 0;
  emptied_whole = 0;
  $display("phase: end frames of end %s vc 0 reaching end %s %0d to %0d link cycles after E of its user-domain reset, held %0d to %0d user cycles",
           end_name(sender), end_name(reset_end), offset_low, offset_high, hold_low, hold_high);

  for (int hold = hold_low; hold <= hold_high; hold++) begin
    for (int offset = offset_low; offset <= offset_high; offset++) begin
      clear_all_counters();

      // Send a filler frame to the stalled sink and wait for an FCT refresh
      env.cfg.ready_percent = 0;
      env.cfg.length_min = frame_bytes;
      env.cfg.length_max = frame_bytes;
      env.cfg.packets[sender][0] = env.sb.accepted[sender][0] + 1;
      run_link(FCT_REFRESH_RESET + 2 * CHANNEL_LATENCY + 300);
      credit = (env.link.known_limit[sender][0] - env.link.charged[sender][0] + CREDIT_MODULO) %
          CREDIT_MODULO;
      // A frame starts only with the frame limit and one row more left, and the first frame
      // is charged that row as well
      frames_before = (credit - 2) / frame_rows;
      if (frames_before < 1)
        fail($sformatf("end %s has %0d rows of credit, less than a frame", end_name(sender),
                       credit));

      // Send a packet whose first frames use that credit
      tail_bytes = test_rng.range(1, 32);
      env.cfg.length_min = frames_before * frame_bytes + tail_bytes;
      env.cfg.length_max = env.cfg.length_min;
      number = env.sb.accepted[sender][0];
      first_id = env.link.frame_count[sender];
      env.cfg.packets[sender][0] = number + 1;
      waited = 0;
      while (eof_frames_sent(sender, number) < frames_before && waited < 20000) begin
        run_link(1);
        waited++;
      end
      run_link(CHANNEL_LATENCY + MAX_SKEW + 100);
      if (eof_frames_sent(sender, number) != frames_before ||
          end_frame_sent(sender, number, first_id, frame))
        fail($sformatf("end %s sent %0d of the %0d first frames of packet %0d, or its end frame",
                       end_name(sender), eof_frames_sent(sender, number), frames_before, number));

      // Run the sink, which frees credit for the end frame, and note when its END word leaves
      env.sb.loss.mark(sender, 0, number);
      env.cfg.ready_percent = 100;
      found = 1'b0;
      waited = 0;
      while (!found && waited < 5000) begin
        run_link(1);
        waited++;
        found = end_frame_sent(sender, number, first_id, frame);
      end
      if (!found) fail($sformatf("end frame of packet %0d not sent", number));
      arrival = frame.end_time + row_complete_delay(sender);
      target = arrival - offset * LINK_PERIOD;

      // Reset the receiver's user domain so that edge E falls on the target
      sink_withdraw_ok[reset_end] = 1'b1;
      do user_edge(reset_end); while (now() + USER_PERIOD < target);
      user_rst_n[reset_end] <= 1'b0;
      user_edge(reset_end);
      edge_e = now();
      user_negedge(reset_end);
      sink_restart[reset_end] = 1'b1;
      repeat (hold - 1) user_edge(reset_end);
      user_rst_n[reset_end] <= 1'b1;
      user_negedge(reset_end);
      sink_restart[reset_end] = 1'b0;
      run_link(100);
      sink_withdraw_ok[reset_end] = 1'b0;

      // The packet counts once, and its end frame at most once more
      run_link(RESET_COUNT_CYCLES + 200);
      read_counters(reset_end, c);
      rounds++;
      if (c.drop_continuation != 0) dropped++;
      else emptied_whole++;
      $display("  round %0d: packet %0d, end frame of %0d bytes at %0.1f link cycles after E, reset held %0d user cycles: DROP_RX_RESET %0d, DROP_CONTINUATION %0d",
               rounds, number, tail_bytes, (arrival - edge_e) / LINK_PERIOD, hold,
               c.drop_rx_reset, c.drop_continuation);
      expect_equal($sformatf("end %s DROP_RX_RESET", end_name(reset_end)), c.drop_rx_reset, 1);
      expect_range($sformatf("end %s DROP_CONTINUATION", end_name(reset_end)),
                   c.drop_continuation, 0, 1);
      expect_equal($sformatf("end %s DROP_TX_RESET", end_name(reset_end)), c.drop_tx_reset, 0);
      expect_no_link_errors($sformatf("end %s", end_name(reset_end)), c);
      read_counters(sender, c);
      expect_equal($sformatf("end %s DROP_TX_RESET", end_name(sender)), c.drop_tx_reset, 0);
      expect_equal($sformatf("end %s DROP_RX_RESET", end_name(sender)), c.drop_rx_reset, 0);
      report_mismatches($sformatf("end frame %0d link cycles after E, reset held %0d", offset,
                                  hold));
    end
  end
  $display("  %0d rounds: end frame emptied with its packet in %0d, dropped and counted in %0d",
           rounds, emptied_whole, dropped);
  if (emptied_whole == 0 || dropped == 0)
    fail("the sweep did not reach end frames on both sides of the emptying");

  // The VC delivers again, and every cut packet went missing whole
  env.cfg.length_min = 1;
  env.cfg.length_max = 1100;
  env.cfg.packets[sender][0] = env.sb.accepted[sender][0] + 4;
  wait_delivered("packets after the sweep");
  run_link(500);
  expect_equal($sformatf("packets of end %s missing", end_name(sender)),
               env.sb.loss.total_missing(sender), rounds);
  expect_equal($sformatf("packets of end %s ended in error", end_name(sender)),
               env.sb.loss.total_error_ended(sender), 0);
  report_mismatches("end frames around a user-domain reset");
  port_check = 1'b0;
  finish_traffic("end frames around a user-domain reset", start);
endtask

task automatic test_loss_link_reset();
  int reset_end;
  if (!$value$plusargs("RESET_END=%d", reset_end)) reset_end = END_A;
  loss_reset_case(1'b1, reset_end, 1'b0, 1'b0);
endtask

task automatic test_loss_user_reset();
  int reset_end;
  if (!$value$plusargs("RESET_END=%d", reset_end)) reset_end = END_A;
  if ($test$plusargs("TAIL")) loss_tail_case(reset_end);
  else if ($test$plusargs("CONTINUATION")) loss_continuation_case(reset_end);
  else loss_reset_case(1'b0, reset_end, 1'b0, 1'b0);
endtask

// The far end resets its link domain while both ends are in mid-frame
task automatic test_loss_far_reset();
  loss_reset_case(1'b1, END_A, 1'b1, 1'b1);
endtask

// User-domain reset of an end whose stalled sink holds a packet, then the counts settle
task automatic user_reset_stalled(input int reset_end);
  $display("  user-domain reset of end %s at link cycle %0d, its sink stalled", end_name(reset_end),
           link_cycle);
  sink_withdraw_ok[reset_end] = 1'b1;
  assert_user_reset(reset_end);
  user_edge(reset_end);
  user_negedge(reset_end);
  sink_restart[reset_end] = 1'b1;
  repeat (19) user_edge(reset_end);
  user_rst_n[reset_end] <= 1'b1;
  user_negedge(reset_end);
  sink_restart[reset_end] = 1'b0;
  run_link(RESET_COUNT_CYCLES + 200);
  sink_withdraw_ok[reset_end] = 1'b0;
endtask

// A packet that B has already ended with an error end beat, emptied by a user-domain reset of B
// before that beat is taken: an uncorrectable row, then an open packet cut by a link reset of A
task automatic test_loss_error_end();
  int number;
  int target;
  int frame_bytes;
  int waited;
  int lengths[$];
  bit ok;
  bit presented;
  longint cycles_taken;
  realtime start;
  realtime asserted;
  counters_t c[ENDS];
  test_rng = new(env.cfg.seed, 32'h506);
  bring_up();
  env.sb.loss = new(LANES);
  start = now();
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 100;
  env.cfg.length_min = 4 * BEAT_BYTES;
  env.cfg.length_max = 8 * BEAT_BYTES;
  set_traffic(END_A, 4);
  wait_delivered("layout packets");
  run_link(200);
  learn_layout(END_B, RAM_RX, END_A, 0, 3, ok);
  if (!ok) fail("can't find the code of a delivered word in B's RX buffer RAM");
  port_check = 1'b1;

  // Case 1: uncorrectable first row, error end beat waiting at the stalled sink
  $display("phase: uncorrectable first row of a packet on vc 0 of B, sink stalled, then a user-domain reset of B");
  clear_all_counters();
  env.cfg.ready_percent = 0;
  run_link(50);
  lengths = '{3 * 4 * FRAME_WORDS - 6};
  target = env.sb.accepted[END_A][0];
  fork
    send_stalled(lengths, number);
    damage_on_write(target, 0, 1'b0, 400, ok);
  join
  if (!ok) fail("the first row of the stalled packet was not found in B's RX buffer RAM");
  env.sb.loss.mark(END_A, 0, number);
  run_link(1500);
  presented = rx_tvalid[END_B][0] && rx_tlast[END_B][0] && rx_tuser[END_B][0] &&
      rx_tkeep[END_B][0] == '0;
  $display("  error end beat of packet %0d %s at the stalled sink", number,
           pick(presented, "presented", "not presented"));
  if (!presented)
    env.mismatches.push_back("no error end beat presented at B's stalled sink after the damaged row");
  loss_counters(END_B, c[END_B]);
  expect_equal("end B EDAC_FAIL before the reset", c[END_B].edac_fail, 1);
  expect_equal("end B DROP_RX_RESET before the reset", c[END_B].drop_rx_reset, 0);
  user_reset_stalled(END_B);
  for (int e = 0; e < ENDS; e++) loss_counters(e, c[e]);
  expect_equal("end B EDAC_FAIL", c[END_B].edac_fail, 1);
  // The packet's one count is its uncorrectable row in EDAC_FAIL
  expect_equal("end B DROP_RX_RESET", c[END_B].drop_rx_reset, 0);
  expect_equal("end B DROP_CONTINUATION", c[END_B].drop_continuation, 0);
  expect_equal("end A DROP_TX_RESET", c[END_A].drop_tx_reset, 0);
  expect_equal("end B DROP_TX_RESET", c[END_B].drop_tx_reset, 0);
  expect_equal("end A DROP_RX_RESET", c[END_A].drop_rx_reset, 0);
  report_mismatches("error end of an uncorrectable row emptied by a user-domain reset");
  env.cfg.ready_percent = 100;
  run_link(500);

  // Case 2: a packet open at B when A's link domain resets
  $display("phase: packet open on vc 0 of B when A's link domain resets, sink stalled, then a user-domain reset of B");
  clear_all_counters();
  frame_bytes = 4 * env.link.frame_limit[END_A];
  env.cfg.length_min = 4 * frame_bytes - 1;
  env.cfg.length_max = env.cfg.length_min;
  env.cfg.ready_percent = 0;
  number = env.sb.accepted[END_A][0];
  env.cfg.packets[END_A][0] = number + 2;
  waited = 0;
  while (source_beats(END_A, number) < 2 * frame_bytes / BEAT_BYTES + 1 && waited < 20000) begin
    user_negedge(END_A);
    waited++;
  end
  if (waited >= 20000) fail("the source did not reach the cut point of its packet");
  env.cfg.pause[END_A] = 1'b1;
  waited = 0;
  while (eof_frames_sent(END_A, number) < 2 && waited < 5000) begin
    run_link(1);
    waited++;
  end
  if (waited >= 5000) fail($sformatf("end A sent fewer than two frames of packet %0d", number));
  run_link(CHANNEL_LATENCY + MAX_SKEW + 200);
  env.sb.loss.mark(END_A, 0, number);

  $display("  link-domain reset of end A at link cycle %0d, two frames of packet %0d stored at B",
           link_cycle, number);
  enable_checks(1'b0);
  watch_quiet();
  assert_link_reset(END_A);
  asserted = now();
  waited = 0;
  while (env.link.quiet_now[END_B] != 8'((1 << LANES) - 1) && waited < 3000) begin
    run_link(1);
    waited++;
  end
  if (waited >= 3000) fail("end B kept sending 3000 link cycles after the reset of end A");
  env.link.reset(END_A);
  env.link.reset(END_B);
  while (link_cycles(asserted, now()) < 150) run_link(1);
  link_rst_n[END_A] <= 1'b1;
  wait_link_up(20000, cycles_taken);
  run_link(RESET_COUNT_CYCLES + 200);
  enable_checks(1'b1);
  presented = rx_tvalid[END_B][0];
  $display("  packet %0d %s at B's stalled sink", number, pick(presented, "presented",
                                                                "not presented"));
  loss_counters(END_B, c[END_B]);
  expect_equal("end B DROP_RX_RESET after the reset of A", c[END_B].drop_rx_reset, 1);
  user_reset_stalled(END_B);
  loss_counters(END_B, c[END_B]);
  expect_equal("end B DROP_RX_RESET after its user-domain reset", c[END_B].drop_rx_reset, 1);
  expect_equal("end B DROP_CONTINUATION", c[END_B].drop_continuation, 0);
  expect_equal("end B DROP_TX_RESET", c[END_B].drop_tx_reset, 0);
  expect_equal("end B EDAC_FAIL", c[END_B].edac_fail, 0);
  env.cfg.ready_percent = 100;
  env.cfg.pause[END_A] = 1'b0;
  wait_delivered("packets after the resets");
  run_link(500);
  loss_counters(END_A, c[END_A]);
  expect_equal("end A DROP_TX_RESET", c[END_A].drop_tx_reset, 1);
  expect_equal("end A DROP_RX_RESET", c[END_A].drop_rx_reset, 0);
  expect_equal("packets of end A missing", env.sb.loss.total_missing(END_A), 2);
  expect_equal("packets of end A ended in error", env.sb.loss.total_error_ended(END_A), 0);
  report_mismatches("error end of a far-end reset emptied by a user-domain reset");
  port_check = 1'b0;
  finish_traffic("error ends emptied by a reset", start);
  clear_all_counters();
  run_link(200);
  check_both(clean_expectation(), clean_expectation());
endtask

// Reset the link domain of one end for 150 cycles. When the link was up, wait for the far end's
// lanes to go quiet, except the lanes in `sending` (outbound only at the far end).
task automatic link_reset_once(input int reset_end, input bit link_was_up,
                               input logic [7:0] sending = '0);
  int waited;
  realtime asserted;
  watch_quiet();
  assert_link_reset(reset_end);
  asserted = now();
  waited = 0;
  while (link_was_up && (env.link.quiet_now[1-reset_end] | sending) != 8'((1 << LANES) - 1) &&
         waited < 3000) begin
    run_link(1);
    waited++;
  end
  if (waited >= 3000) fail("the far end kept sending 3000 link cycles after the reset");
  env.link.reset(END_A);
  env.link.reset(END_B);
  while (link_cycles(asserted, now()) < 150) run_link(1);
  link_rst_n[reset_end] <= 1'b1;
endtask

// Two link resets of A close together, the second while the counts of the first are due.
// Both sinks stall with one-frame packets, so every packet that the resets lose is a whole
// packet held in A's buffers, and each must be counted once at A. The statistics clear of the
// second reset removes the counts of the first that were already made, so the counts that A
// makes between the resets are summed at its statistics input and added to what the counters
// hold after the second reset.
task automatic test_loss_double_reset();
  int gap;
  int lost[ENDS];
  int made_tx_before;
  int made_rx_before;
  int made_tx_after;
  int made_rx_after;
  bit first_ended;
  bit second_begun;
  bit sampling;
  logic [31:0] tx_before;
  logic [31:0] rx_before;
  longint cycles_taken;
  realtime start;
  realtime released;
  counters_t c[ENDS];
  if (!$value$plusargs("RESET_GAP=%d", gap)) gap = 8;
  test_rng = new(env.cfg.seed, 32'h507);
  bring_up();
  env.sb.loss = new(LANES);
  clear_all_counters();
  start = now();
  env.cfg.length_min = 1;
  env.cfg.length_max = 4 * FRAME_WORDS;
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 0;
  set_traffic(END_A, -1);
  set_traffic(END_B, -1);
  port_check = 1'b1;

  // Fill both buffers at both ends, then let the last frames be acknowledged
  $display("phase: both sinks stalled until the buffers fill");
  run_link(8000);
  env.cfg.pause[END_A] = 1'b1;
  env.cfg.pause[END_B] = 1'b1;
  run_link(1500);
  for (int e = 0; e < ENDS; e++)
  for (int v = 0; v < VCS; v++)
  foreach (env.sb.expected[e][v][i]) env.sb.loss.mark(e, v, env.sb.expected[e][v][i].number);

  $display("phase: link-domain reset of A at link cycle %0d, a second one %0d link cycles after it ends",
           link_cycle, gap);
  enable_checks(1'b0);
  sink_withdraw_ok[END_A] = 1'b1;
  link_reset_once(END_A, 1'b1);
  released = now();

  // Sum the drop counts that reach A's counters in each link cycle out of reset
  // The sample is taken at the falling edge on A's registered link reset, which trails
  // the port by one cycle and is the level the counters see at the next rising edge. The
  // counts of the cycle before that edge are made and then lost with the clear, so they
  // count as made before it. The first reset's registered tail is skipped.
  made_tx_before = 0;
  made_rx_before = 0;
  made_tx_after = 0;
  made_rx_after = 0;
  first_ended = 1'b0;
  second_begun = 1'b0;
  sampling = 1'b1;
  fork
    while (sampling) begin
      @(negedge link_clk);
      if (gen_end[END_A].u_dut.link_rst_n) first_ended = 1'b1;
      if (!gen_end[END_A].u_dut.link_rst_n) begin
        if (first_ended) second_begun = 1'b1;
      end else if (second_begun) begin
        made_tx_after += int'(gen_end[END_A].u_dut.events.drop_tx_reset);
        made_rx_after += int'(gen_end[END_A].u_dut.events.drop_rx_reset);
      end else begin
        made_tx_before += int'(gen_end[END_A].u_dut.events.drop_tx_reset);
        made_rx_before += int'(gen_end[END_A].u_dut.events.drop_rx_reset);
      end
    end
  join_none

  // With time to spare, read what the first reset has counted halfway to the second
  if (gap >= 100) begin
    while (link_cycles(released, now()) < gap / 2) run_link(1);
    apb_read(END_A, REG_DROP_TX_RESET, tx_before);
    apb_read(END_A, REG_DROP_RX_RESET, rx_before);
    if (link_cycles(released, now()) >= gap)
      env.mismatches.push_back("the counter reads ran past the second reset's start");
  end
  while (link_cycles(released, now()) < gap) run_link(1);
  $display("  end A made DROP_TX_RESET %0d and DROP_RX_RESET %0d before the second reset",
           made_tx_before, made_rx_before);
  if (gap >= 100) begin
    $display("  end A read DROP_TX_RESET %0d and DROP_RX_RESET %0d at %0d link cycles", tx_before,
             rx_before, gap / 2);
    if (int'(tx_before) > made_tx_before || int'(rx_before) > made_rx_before)
      env.mismatches.push_back("a counter read before the second reset holds counts never made");
  end
  link_reset_once(END_A, 1'b0);
  wait_link_up(20000, cycles_taken);
  run_link(RESET_COUNT_CYCLES + 1000);
  sink_withdraw_ok[END_A] = 1'b0;
  enable_checks(1'b1);
  for (int e = 0; e < ENDS; e++) loss_counters(e, c[e]);
  sampling = 1'b0;
  run_link(1);

  // Release everything, then compare the counts with the packets that never arrived
  env.cfg.ready_percent = 100;
  env.cfg.pause[END_A] = 1'b0;
  env.cfg.pause[END_B] = 1'b0;
  port_check = 1'b0;

  // Packets sent after the resets show the lost ones as missing
  run_link(3000);
  finish_traffic("two link resets of A", start);
  for (int e = 0; e < ENDS; e++) begin
    lost[e] = env.sb.loss.total_missing(e) + env.sb.loss.total_error_ended(e);
    $display("  packets of end %s lost: %0d", end_name(e), lost[e]);
  end
  if (lost[END_A] == 0 || lost[END_B] == 0)
    env.mismatches.push_back("the resets lost no packet of one end, so the case was not reached");
  if (gap >= 40 && made_tx_before == 0)
    env.mismatches.push_back({"no count of the first reset was made before the second, ",
                              "so its clear was not reached"});

  // The counters hold what was made after the second reset began
  expect_equal("end A DROP_TX_RESET against the counts made after the second reset",
               c[END_A].drop_tx_reset, made_tx_after);
  expect_equal("end A DROP_RX_RESET against the counts made after the second reset",
               c[END_A].drop_rx_reset, made_rx_after);

  // Every lost packet is counted once, before the second reset or after it
  expect_equal("end A DROP_TX_RESET made before the second reset and held after it",
               made_tx_before + c[END_A].drop_tx_reset, lost[END_A]);
  expect_equal("end A DROP_RX_RESET made before the second reset and held after it",
               made_rx_before + c[END_A].drop_rx_reset, lost[END_B]);
  expect_equal("end B DROP_TX_RESET", c[END_B].drop_tx_reset, 0);
  expect_equal("end B DROP_RX_RESET", c[END_B].drop_rx_reset, 0);
  report_mismatches("counts of two link resets close together");
  clear_all_counters();
  run_link(200);
  check_both(clean_expectation(), clean_expectation());
endtask

// A link-domain reset of A with both sinks stalled, then a user-domain reset of A a given number
// of link cycles after the link reset ends, around the cycle in which A's buffers start to
// settle. The user reset finds A's buffers already emptied, so A's counts are those of the link
// reset alone, and every packet lost is a whole packet held in A's buffers.
task automatic test_loss_link_user_reset();
  int after;
  int lost[ENDS];
  bit user_reset_done;
  longint cycles_taken;
  realtime start;
  realtime released;
  realtime user_reset_time;
  realtime tx_settle_time;
  realtime rx_settle_time;
  counters_t c[ENDS];
  if (!$value$plusargs("USER_RESET_AFTER=%d", after)) after = 10;
  test_rng = new(env.cfg.seed, 32'h508);
  bring_up();
  env.sb.loss = new(LANES);
  clear_all_counters();
  start = now();
  env.cfg.length_min = 1;
  env.cfg.length_max = 4 * FRAME_WORDS;
  env.cfg.gap_percent = 0;
  env.cfg.ready_percent = 0;
  set_traffic(END_A, -1);
  set_traffic(END_B, -1);
  port_check = 1'b1;

  // Fill both buffers at both ends, then let the last frames be acknowledged
  $display("phase: both sinks stalled until the buffers fill");
  run_link(8000);
  env.cfg.pause[END_A] = 1'b1;
  env.cfg.pause[END_B] = 1'b1;
  run_link(1500);
  for (int e = 0; e < ENDS; e++)
  for (int v = 0; v < VCS; v++)
  foreach (env.sb.expected[e][v][i]) env.sb.loss.mark(e, v, env.sb.expected[e][v][i].number);

  // Note the first settle starts of A's buffers and the edge at which A's user logic enters reset
  user_reset_done = 1'b0;
  user_reset_time = 0;
  tx_settle_time = 0;
  rx_settle_time = 0;
  fork
    begin
      wait (!link_rst_n[END_A]);
      wait (link_rst_n[END_A]);
      while (user_reset_time == 0 || tx_settle_time == 0 || rx_settle_time == 0) begin
        @(posedge link_clk);
        if (tx_settle_time == 0 && gen_end[END_A].u_dut.u_vc_tx_buf.link_settle_start)
          tx_settle_time = $realtime;
        if (rx_settle_time == 0 && gen_end[END_A].u_dut.u_vc_rx_buf.link_settle_start)
          rx_settle_time = $realtime;
      end
    end
    begin
      wait (!gen_end[END_A].u_dut.user_rst_n);
      user_edge(END_A);
      user_reset_time = $realtime;
    end
    begin
      wait (!link_rst_n[END_A]);
      wait (link_rst_n[END_A]);
      repeat (after) @(posedge link_clk);
      user_reset_stalled(END_A);
      user_reset_done = 1'b1;
    end
  join_none

  $display("phase: link-domain reset of A at link cycle %0d, a user-domain reset of A %0d link cycles after it ends",
           link_cycle, after);
  enable_checks(1'b0);
  sink_withdraw_ok[END_A] = 1'b1;
  link_reset_once(END_A, 1'b1);
  released = now();

  // No APB access of A may be in progress at its user reset
  wait (user_reset_done);
  wait_link_up(20000, cycles_taken);
  run_link(RESET_COUNT_CYCLES + 1000);
  $display("  A's user logic entered reset %0d link cycles after the link reset ended, %0d after the transmit buffer's first settle start and %0d after the receive buffer's",
           link_cycles(released, user_reset_time), link_cycles(tx_settle_time, user_reset_time),
           link_cycles(rx_settle_time, user_reset_time));
  enable_checks(1'b1);
  for (int e = 0; e < ENDS; e++) loss_counters(e, c[e]);

  // Release everything, then compare the counts with the packets that never arrived
  env.cfg.ready_percent = 100;
  env.cfg.pause[END_A] = 1'b0;
  env.cfg.pause[END_B] = 1'b0;
  port_check = 1'b0;

  // Packets sent after the resets show the lost ones as missing
  run_link(3000);
  finish_traffic("a link reset of A, then a user reset of A", start);
  for (int e = 0; e < ENDS; e++) begin
    lost[e] = env.sb.loss.total_missing(e) + env.sb.loss.total_error_ended(e);
    $display("  packets of end %s lost: %0d", end_name(e), lost[e]);
  end
  if (lost[END_A] == 0 || lost[END_B] == 0)
    env.mismatches.push_back("the resets lost no packet of one end, so the case was not reached");
  expect_equal("end A DROP_TX_RESET", c[END_A].drop_tx_reset, lost[END_A]);
  expect_equal("end A DROP_RX_RESET", c[END_A].drop_rx_reset, lost[END_B]);
  expect_equal("end B DROP_TX_RESET", c[END_B].drop_tx_reset, 0);
  expect_equal("end B DROP_RX_RESET", c[END_B].drop_rx_reset, 0);
  report_mismatches("counts of a link reset followed by a user reset");
  clear_all_counters();
  run_link(200);
  check_both(clean_expectation(), clean_expectation());
endtask
