// SECDED decoder

module ldg_secded_dec #(
    parameter int DATA_BITS = 32
) (
    input  logic [ldg_pkg::secded_width(DATA_BITS)-1:0] i_code,
    output logic [                       DATA_BITS-1:0] o_data,
    output logic                                        o_corrected,
    output logic                                        o_uncorrectable
);

  localparam int CODE_BITS = ldg_pkg::secded_width(DATA_BITS);
  localparam int LAST_POSITION = CODE_BITS - 1;
  localparam int CHECK_BITS = $clog2(CODE_BITS);

  // Position of data bit index in the Hamming word
  function automatic int data_position(int index);
    int position = 0;
    for (int seen = -1; seen < index;) begin
      position++;
      if ((position & (position - 1)) != 0) begin
        seen++;
      end
    end
    return position;
  endfunction

  logic [ CHECK_BITS-1:0] syndrome;
  logic                   parity_error;
  logic                   syndrome_in_range;
  logic [LAST_POSITION:1] flip;
  logic [LAST_POSITION:1] corrected;

  // Compute the syndrome
  always_comb begin
    syndrome = '0;
    for (int c = 0; c < CHECK_BITS; c++) begin
      for (int p = 1; p <= LAST_POSITION; p++) begin
        if ((p & (1 << c)) != 0) begin
          syndrome[c] ^= i_code[p];
        end
      end
    end
  end

  assign parity_error = ^i_code;
  // The check is constant when the code fills its syndrome range (e.g. 5 data bits)
  /* verilator lint_off CMPCONST */
  assign syndrome_in_range = (syndrome <= CHECK_BITS'(LAST_POSITION));
  /* verilator lint_on CMPCONST */

  // Flip the bit the syndrome points at
  always_comb begin
    for (int p = 1; p <= LAST_POSITION; p++) begin
      flip[p] = parity_error && (syndrome == CHECK_BITS'(p));
    end
  end

  assign corrected = i_code[LAST_POSITION:1] ^ flip;

  // Pick the data bits
  always_comb begin
    for (int d = 0; d < DATA_BITS; d++) begin
      o_data[d] = corrected[data_position(d)];
    end
  end

  // Classify
  // A zero syndrome with a parity error is a flipped overall parity bit.
  assign o_corrected = parity_error && syndrome_in_range;
  assign o_uncorrectable = (syndrome != '0) && (!parity_error || !syndrome_in_range);

`ifndef SYNTHESIS
  // Outcomes are exclusive
  always_comb begin
    a_one_outcome : assert (!(o_corrected && o_uncorrectable));
  end
`endif

endmodule
