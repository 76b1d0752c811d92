// CRC-16 over frame rows

module ldg_crc16_row
  import ldg_pkg::*;
#(
    parameter int LANES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Row, taken in the word stage
    input logic                          i_valid,
    input logic                          i_sof_valid,
    input word_t                         i_sof,
    input word_t [            LANES-1:0] i_data,
    input logic  [$clog2(LANES + 1)-1:0] i_count,
    input logic  [                 15:0] i_end,

    // CRC-16 up to and with the end word of the row taken one cycle earlier
    output logic [15:0] o_crc_end
);

  localparam int COUNT_BITS = $clog2(LANES + 1);
  localparam int END_BITS = 16;
  localparam crc16_word_map_t SOF_MAP = crc16_word_map(0);
  localparam logic [15:0] SOF_BASE = crc16_zero_bits(CRC16_INIT, WORD_BITS);
  localparam crc16_word_map_t END_WORD_MAP = crc16_word_map(-END_BITS);

  // Word stage
  logic [LANES-1:0][15:0] word_share;
  logic [15:0] full_share;
  logic [LANES:0][15:0] payload_share;
  logic [LANES:0][15:0] tail_share;
  logic [15:0] sof_crc;
  logic [15:0] end_share;
  logic valid_r;
  logic sof_valid_r;
  logic [15:0] sof_crc_r;
  logic [COUNT_BITS-1:0] count_r;
  logic [15:0] payload_share_r;
  logic [15:0] tail_share_r;

  // Combine stage
  logic [15:0] start;
  logic [LANES:0][15:0] start_payload;
  logic [LANES:0][15:0] start_end;
  logic [15:0] crc_payload;
  logic [15:0] crc_running_r;

  // Share of each payload word, placed as if the row were full
  // The CRC is linear, so a word's share is its CRC from a zero state moved on
  // over the words after it, and the shares of a row add up by XOR.
  for (genvar word = 0; word < LANES; word++) begin : g_word
    localparam crc16_word_map_t MAP = crc16_word_map(WORD_BITS * (LANES - 1 - word));

    assign word_share[word] = (word < int'(i_count)) ? crc16_word_apply(MAP, i_data[word]) : '0;
  end

  always_comb begin
    full_share = '0;
    for (int word = 0; word < LANES; word++) begin
      full_share ^= word_share[word];
    end
  end

  // Step a short row's share back over the missing words
  for (genvar count = 0; count <= LANES; count++) begin : g_share
    localparam crc16_state_map_t PAYLOAD_MAP = crc16_state_map(-WORD_BITS * (LANES - count));
    localparam crc16_state_map_t TAIL_MAP =
        crc16_state_map(END_BITS - WORD_BITS * (LANES - count));

    assign payload_share[count] = crc16_state_apply(PAYLOAD_MAP, full_share);
    assign tail_share[count] = crc16_state_apply(TAIL_MAP, full_share);
  end

  // Start a frame at its SOF
  assign sof_crc = crc16_word_apply(SOF_MAP, i_sof) ^ SOF_BASE;

  // Share of the end word's bytes 0 and 1
  assign end_share = crc16_word_apply(END_WORD_MAP, {16'h0000, i_end});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      sof_valid_r <= i_sof_valid;
      sof_crc_r <= sof_crc;
      count_r <= i_count;
      payload_share_r <= payload_share[i_count];
      tail_share_r <= tail_share[i_count] ^ end_share;
    end
  end

  // Move the running CRC over the row's words
  assign start = sof_valid_r ? sof_crc_r : crc_running_r;

  for (genvar count = 0; count <= LANES; count++) begin : g_start
    localparam crc16_state_map_t AHEAD_MAP = crc16_state_map(WORD_BITS * count);
    localparam crc16_state_map_t AHEAD_END_MAP = crc16_state_map(WORD_BITS * count + END_BITS);

    assign start_payload[count] = crc16_state_apply(AHEAD_MAP, start);
    assign start_end[count] = crc16_state_apply(AHEAD_END_MAP, start);
  end

  assign crc_payload = start_payload[count_r] ^ payload_share_r;
  assign o_crc_end = start_end[count_r] ^ tail_share_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_running_r <= CRC16_INIT;
    end else if (valid_r) begin
      crc_running_r <= crc_payload;
    end
  end

`ifndef SYNTHESIS
  // Bytewise CRC of a row's payload words, for the check below
  function automatic logic [15:0] crc16_row_reference(logic [15:0] crc, word_t [LANES-1:0] data,
                                                      logic [COUNT_BITS-1:0] count);
    logic [15:0] value;
    value = crc;
    for (int word = 0; word < LANES; word++) begin
      if (word < int'(count)) begin
        value = crc16_word(value, data[word]);
      end
    end
    return value;
  endfunction

  // Count in range, where the field can hold more than LANES
  if ((1 << COUNT_BITS) > LANES + 1) begin : g_count_check
    a_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> 32'(i_count) <= LANES)
    else $error("row with %0d payload words", i_count);
  end

  // Both stages agree with the bytewise CRC of the package
  a_combine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |=> o_crc_end == crc16_end(
      crc16_row_reference(
          $past(i_sof_valid) ? crc16_word(CRC16_INIT, $past(i_sof)) : crc_running_r,
          $past(i_data),
          $past(i_count)
      ),
      {16'h0000, $past(i_end)}
  ))
  else $error("row CRC differs from the bytewise CRC");
`endif

endmodule
