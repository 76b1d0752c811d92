// Row SECDED decoder

module ldg_row_dec #(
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
    input  logic [         CODE_BITS-1:0]                i_code,
    output logic [             WORDS-1:0][WORD_BITS-1:0] o_words,
    output logic [SIDEBAND_PORT_BITS-1:0]                o_sideband,
    output logic [             WORDS-1:0]                o_word_fail,
    output logic                                         o_sideband_fail,
    output logic                                         o_corrected,
    output logic                                         o_fail
);

  logic [WORDS-1:0] word_corrected;
  logic sideband_corrected;

  // Decode each word
  for (genvar word = 0; word < WORDS; word++) begin : g_word
    ldg_secded_dec #(
        .DATA_BITS(WORD_BITS)
    ) u_dec (
        .i_code         (i_code[word*WORD_CODE_BITS+:WORD_CODE_BITS]),
        .o_data         (o_words[word]),
        .o_corrected    (word_corrected[word]),
        .o_uncorrectable(o_word_fail[word])
    );
  end

  // Decode the sideband
  if (SIDEBAND_BITS > 0) begin : g_sideband
    ldg_secded_dec #(
        .DATA_BITS(SIDEBAND_BITS)
    ) u_dec (
        .i_code         (i_code[WORDS*WORD_CODE_BITS+:SIDEBAND_CODE_BITS]),
        .o_data         (o_sideband),
        .o_corrected    (sideband_corrected),
        .o_uncorrectable(o_sideband_fail)
    );
  end else begin : g_no_sideband
    assign o_sideband = '0;
    assign sideband_corrected = 1'b0;
    assign o_sideband_fail = 1'b0;
  end

  // Gather the row outcome
  // A row with an uncorrectable codeword is not also reported as corrected.
  assign o_fail = (|o_word_fail) || o_sideband_fail;
  assign o_corrected = ((|word_corrected) || sideband_corrected) && !o_fail;

endmodule
