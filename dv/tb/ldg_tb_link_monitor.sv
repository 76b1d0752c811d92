// Transmit-side link word monitor for one end

module ldg_tb_link_monitor
  import ldg_tb_pkg::*;
#(
    parameter int LANES  = 4,
    parameter int END_ID = 0
) (
    input logic i_clk,
    input logic [LANES-1:0][31:0] i_tx_data,
    input logic [LANES-1:0][3:0] i_tx_k,
    input logic [LANES-1:0] i_tx_quiet,
    input logic [LANES-1:0] i_pd,
    input logic i_enable
);

  scramble_state_t scramble[LANES];

  // Take words in ascending lane order, as the far end reassembles them, data words descrambled
  always @(posedge i_clk) begin
    logic [7:0] quiet;
    logic [LANES-1:0][31:0] plain;
    for (int lane = 0; lane < LANES; lane++) begin
      plain[lane] = i_tx_data[lane];
      if (i_tx_quiet[lane] === 1'b0 && i_pd[lane] === 1'b0) begin
        plain[lane] = descramble(i_tx_data[lane], i_tx_k[lane], scramble[lane]);
        scramble[lane] = scramble_take(scramble[lane], lane, i_tx_data[lane], i_tx_k[lane]);
      end
    end
    if (env != null && i_enable) begin
      quiet = '0;
      for (int lane = 0; lane < LANES; lane++)
      quiet[lane] = i_tx_quiet[lane] !== 1'b0 || i_pd[lane] !== 1'b0;
      env.link.begin_cycle(END_ID, $realtime, quiet);
      for (int lane = 0; lane < LANES; lane++) begin
        if (quiet[lane]) continue;
        if (i_tx_k[lane] == 4'b0001 && i_tx_data[lane][7:0] == 8'h3C)
          env.link.tx_align(END_ID, i_tx_data[lane]);
        if (i_tx_k[lane] == 4'b0001 && i_tx_data[lane][7:0] inside {8'hBC, 8'h3C}) continue;
        env.link.tx_word(END_ID, lane, plain[lane], i_tx_k[lane], $realtime);
      end
    end
  end

endmodule
