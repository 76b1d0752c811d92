// SECDED encoder

module ldg_secded_enc #(
    parameter int DATA_BITS = 32
) (
    input  logic [                       DATA_BITS-1:0] i_data,
    output logic [ldg_pkg::secded_width(DATA_BITS)-1:0] o_code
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

  logic [LAST_POSITION:1] hamming;

  always_comb begin
    // Place the data bits
    hamming = '0;
    for (int d = 0; d < DATA_BITS; d++) begin
      hamming[data_position(d)] = i_data[d];
    end

    // Fill each check bit with even parity over its group
    for (int c = 0; c < CHECK_BITS; c++) begin
      for (int p = 1; p <= LAST_POSITION; p++) begin
        if ((p & (1 << c)) != 0 && p != (1 << c)) begin
          hamming[1<<c] ^= hamming[p];
        end
      end
    end
  end

  // Append overall parity at bit 0
  assign o_code = {hamming, ^hamming};

endmodule
