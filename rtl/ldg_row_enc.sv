// Row SECDED encoder

module ldg_row_enc #(
    parameter int WORDS = 4,
    parameter int WORD_BITS = 32,
    parameter int SIDEBAND_BITS = 0,
    localparam int WORD_CODE_BITS = ldg_pkg::secded_width(WORD_BITS),
    localparam int SIDEBAND_CODE_BITS = (SIDEBAND_BITS > 0) ? ldg_pkg::secded_width(
        SIDEBAND_BITS
    ) : 0,
    localparam int CODE_BITS = WORDS * WORD_CODE_BITS + SIDEBAND_CODE_BITS,
    localparam int SIDEBAND_PORT_BITS = (SIDEBAND_BITS > 0) ? SIDEBAND_BITS : 1
) (
    input  logic [             WORDS-1:0][WORD_BITS-1:0] i_words,
    input  logic [SIDEBAND_PORT_BITS-1:0]                i_sideband,
    output logic [         CODE_BITS-1:0]                o_code
);

  // Encode each word
  for (genvar word = 0; word < WORDS; word++) begin : g_word
    ldg_secded_enc #(
        .DATA_BITS(WORD_BITS)
    ) u_enc (
        .i_data(i_words[word]),
        .o_code(o_code[word*WORD_CODE_BITS+:WORD_CODE_BITS])
    );
  end

  // Encode the sideband above the words
  if (SIDEBAND_BITS > 0) begin : g_sideband
    ldg_secded_enc #(
        .DATA_BITS(SIDEBAND_BITS)
    ) u_enc (
        .i_data(i_sideband),
        .o_code(o_code[WORDS*WORD_CODE_BITS+:SIDEBAND_CODE_BITS])
    );
  end else begin : g_no_sideband
    logic unused_sideband;
    assign unused_sideband = ^i_sideband;
  end

endmodule
