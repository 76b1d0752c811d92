// Broadcast source and sink for one end

module ldg_tb_bcast
  import ldg_tb_pkg::*;
#(
    parameter int END_ID = 0
) (
    input logic i_clk,

    output logic o_tx_valid,
    input logic i_tx_ready,
    output logic [7:0] o_tx_channel,
    output logic [63:0] o_tx_data,

    input logic i_rx_valid,
    output logic o_rx_ready,
    input logic [7:0] i_rx_channel,
    input logic [63:0] i_rx_data
);

  rng_c rng;
  int   number = 0;

  initial begin
    o_tx_valid = 1'b0;
    o_tx_channel = '0;
    o_tx_data = '0;
    o_rx_ready = 1'b0;
  end

  always @(posedge i_clk) begin
    if (env == null || !env.running) begin
      o_tx_valid <= 1'b0;
      o_rx_ready <= 1'b0;
    end else begin
      if (rng == null) rng = new(env.cfg.seed, 32'h300 + 32'(END_ID));

      // Send numbered messages
      if (o_tx_valid && i_tx_ready) begin
        env.sb.bc_push(END_ID, {o_tx_channel, o_tx_data});
        note_progress();
        number++;
      end
      if (!o_tx_valid || i_tx_ready) begin
        if (number < env.cfg.bc_messages[END_ID] && !rng.percent(env.cfg.bc_gap_percent)) begin
          o_tx_valid   <= 1'b1;
          o_tx_channel <= 8'(rng.next());
          o_tx_data    <= {8'hBC, 7'd0, 1'(END_ID), 16'(number), rng.next()};
        end else begin
          o_tx_valid <= 1'b0;
        end
      end

      // Receive
      if (i_rx_valid && o_rx_ready) begin
        env.sb.bc_receive(END_ID, {i_rx_channel, i_rx_data});
        note_progress();
      end
      o_rx_ready <= rng.percent(env.cfg.bc_ready_percent);
    end
  end

endmodule
