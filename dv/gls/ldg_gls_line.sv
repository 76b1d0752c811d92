// Netlist test lane channel

module ldg_gls_line #(
    parameter int DELAY = 40,
    parameter int SEED  = 1
) (
    input logic i_tx_clk,
    input logic [31:0] i_tx_data,
    input logic [3:0] i_tx_k,
    input logic i_tx_quiet,
    input logic i_tx_pd,

    input logic i_rx_clk,
    input logic i_rx_pd,
    output logic [31:0] o_rx_data,
    output logic [3:0] o_rx_k,
    output logic [3:0] o_rx_cv,
    output logic o_rx_lol
);

  logic        [31:0] data_line  [DELAY];
  logic        [ 3:0] k_line     [DELAY];
  logic               signal_line[DELAY];
  int unsigned        noise;

  // Start with no signal on the wire
  initial begin
    for (int i = 0; i < DELAY; i++) begin
      data_line[i] = '0;
      k_line[i] = '0;
      signal_line[i] = 1'b0;
    end
    noise = SEED;
    o_rx_data = '0;
    o_rx_k = '0;
    o_rx_cv = '0;
    o_rx_lol = 1'b1;
  end

  // Words move on falling edges to avoid racing the netlist's flops at the
  // rising edge. Both link clocks share one frequency, so no word is dropped or
  // repeated. An unknown quiet or power-down flag is taken as no signal.
  always @(negedge i_tx_clk) begin
    for (int i = DELAY - 1; i > 0; i--) begin
      data_line[i] <= data_line[i-1];
      k_line[i] <= k_line[i-1];
      signal_line[i] <= signal_line[i-1];
    end
    data_line[0] <= i_tx_data;
    k_line[0] <= i_tx_k;
    signal_line[0] <= (i_tx_quiet === 1'b0) && (i_tx_pd === 1'b0);
  end

  // Present the word, or noise with loss of lock when there is no signal
  always @(negedge i_rx_clk) begin
    noise = noise ^ (noise << 13);
    noise = noise ^ (noise >> 17);
    noise = noise ^ (noise << 5);
    if (signal_line[DELAY-1] && i_rx_pd === 1'b0) begin
      o_rx_data <= data_line[DELAY-1];
      o_rx_k <= k_line[DELAY-1];
      o_rx_cv <= '0;
      o_rx_lol <= 1'b0;
    end else begin
      o_rx_data <= noise;
      o_rx_k <= noise[3:0];
      o_rx_cv <= noise[7:4];
      o_rx_lol <= 1'b1;
    end
  end

endmodule
