// Broadcast channel

module ldg_bcast
  import ldg_pkg::*;
(
    input logic i_user_clk,
    input logic i_user_rst_n,
    input logic i_link_clk,
    input logic i_link_rst_n,

    // User port
    input logic i_bc_tx_valid,
    output logic o_bc_tx_ready,
    input logic [BCAST_CHANNEL_BITS-1:0] i_bc_tx_channel,
    input logic [BCAST_DATA_BITS-1:0] i_bc_tx_data,
    output logic o_bc_rx_valid,
    input logic i_bc_rx_ready,
    output logic [BCAST_CHANNEL_BITS-1:0] o_bc_rx_channel,
    output logic [BCAST_DATA_BITS-1:0] o_bc_rx_data,

    // Link side, transmit
    output logic o_tx_msg_valid,
    output logic [BCAST_CHANNEL_BITS-1:0] o_tx_msg_channel,
    output logic [BCAST_DATA_BITS-1:0] o_tx_msg_data,
    input logic i_tx_msg_take,

    // Link side, receive
    input logic i_rx_msg_valid,
    input logic [BCAST_CHANNEL_BITS-1:0] i_rx_msg_channel,
    input logic [BCAST_DATA_BITS-1:0] i_rx_msg_data,
    output logic o_rx_drop
);

  localparam int MESSAGE_BITS = BCAST_CHANNEL_BITS + BCAST_DATA_BITS;
  localparam int DEPTH_LOG2 = 2;

  logic rx_ready;
  logic rx_drop_r;

  // Transmit messages
  ldg_async_fifo #(
      .WIDTH(MESSAGE_BITS),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_tx_fifo (
      .i_wr_clk  (i_user_clk),
      .i_wr_rst_n(i_user_rst_n),
      .i_wr_valid(i_bc_tx_valid),
      .o_wr_ready(o_bc_tx_ready),
      .i_wr_data ({i_bc_tx_channel, i_bc_tx_data}),
      .i_rd_clk  (i_link_clk),
      .i_rd_rst_n(i_link_rst_n),
      .o_rd_valid(o_tx_msg_valid),
      .i_rd_ready(i_tx_msg_take),
      .o_rd_data ({o_tx_msg_channel, o_tx_msg_data})
  );

  // Received messages
  ldg_async_fifo #(
      .WIDTH(MESSAGE_BITS),
      .DEPTH_LOG2(DEPTH_LOG2)
  ) u_rx_fifo (
      .i_wr_clk  (i_link_clk),
      .i_wr_rst_n(i_link_rst_n),
      .i_wr_valid(i_rx_msg_valid),
      .o_wr_ready(rx_ready),
      .i_wr_data ({i_rx_msg_channel, i_rx_msg_data}),
      .i_rd_clk  (i_user_clk),
      .i_rd_rst_n(i_user_rst_n),
      .o_rd_valid(o_bc_rx_valid),
      .i_rd_ready(i_bc_rx_ready),
      .o_rd_data ({o_bc_rx_channel, o_bc_rx_data})
  );

  // Count a message that finds the receive FIFO full
  always_ff @(posedge i_link_clk) begin
    if (!i_link_rst_n) begin
      rx_drop_r <= 1'b0;
    end else begin
      rx_drop_r <= i_rx_msg_valid && !rx_ready;
    end
  end

  assign o_rx_drop = rx_drop_r;

`ifndef SYNTHESIS
  // Take only a presented message
  a_tx_take_valid :
  assert property (@(posedge i_link_clk) disable iff (!i_link_rst_n)
      i_tx_msg_take |-> o_tx_msg_valid)
  else $error("broadcast message taken while none waits");

  // Presented message holds until taken
  // A FIFO that closes for a reset of the other domain withdraws its message.
  // ldg_async_fifo checks that this happens only then.
  a_tx_hold :
  assert property (@(posedge i_link_clk) disable iff (!i_link_rst_n)
      o_tx_msg_valid && !i_tx_msg_take |=> !o_tx_msg_valid || $stable(
      {o_tx_msg_channel, o_tx_msg_data}
  ))
  else $error("broadcast message changed before it was taken");

  a_rx_hold :
  assert property (@(posedge i_user_clk) disable iff (!i_user_rst_n)
      o_bc_rx_valid && !i_bc_rx_ready |=> !o_bc_rx_valid || $stable(
      {o_bc_rx_channel, o_bc_rx_data}
  ))
  else $error("received message changed before it was taken");
`endif

endmodule
