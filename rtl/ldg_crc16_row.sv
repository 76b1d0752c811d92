// CRC-16 over one frame row

module ldg_crc16_row
  import ldg_pkg::*;
#(
    parameter int LANES = 4
) (
    input  logic  [                 15:0] i_crc,
    input  logic                          i_sof_valid,
    input  word_t                         i_sof,
    input  word_t [            LANES-1:0] i_data,
    input  logic  [$clog2(LANES + 1)-1:0] i_count,
    input  word_t                         i_end,
    output logic  [                 15:0] o_crc_payload,
    output logic  [                 15:0] o_crc_end
);

  logic [LANES:0][15:0] tap;

  // Start from the SOF when the row opens a frame
  assign tap[0] = i_sof_valid ? crc16_word(CRC16_INIT, i_sof) : i_crc;

  // Chain the payload words
  for (genvar word = 0; word < LANES; word++) begin : g_word
    assign tap[word+1] = crc16_word(tap[word], i_data[word]);
  end

  // Stop after the valid words
  always_comb begin
    o_crc_payload = tap[0];
    for (int word = 1; word <= LANES; word++) begin
      if (i_count == ($clog2(LANES + 1))'(word)) begin
        o_crc_payload = tap[word];
      end
    end
  end

  assign o_crc_end = crc16_end(o_crc_payload, i_end);

endmodule
