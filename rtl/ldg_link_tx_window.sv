// Retry window and replay triggers

module ldg_link_tx_window
  import ldg_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_link_reset,
    input  logic         i_link_up,
    input  logic         i_auto_switched,
    input  logic  [11:0] i_ack_timeout,
    input  ack_t         i_rx_ack,
    input  nack_t        i_rx_nack,
    input  logic         i_number,
    input  logic         i_replay_busy,
    output seq_t         o_oldest,
    output seq_t         o_next,
    output logic         o_trigger,
    output logic         o_soft_trigger
);

  seq_t oldest_r;
  seq_t oldest_nxt;
  seq_t next_r;
  seq_t after_ack;
  recovery_t last_recovery_r;
  logic [11:0] timer_r;
  logic [11:0] timer_nxt;
  logic trigger_r;
  logic soft_trigger_r;
  logic ack_moves;
  logic nack_acts;
  logic timed_out;
  logic trigger_nxt;
  logic soft_trigger_nxt;

  // Distance test for the window A to N, both included
  function automatic logic in_window(seq_t seq, seq_t oldest, seq_t next);
    return seq_t'(seq - oldest) <= seq_t'(next - oldest);
  endfunction

  // Apply the ACK first, then the NACK
  assign ack_moves = i_rx_ack.valid && in_window(i_rx_ack.seq, oldest_r, next_r);
  assign after_ack = ack_moves ? i_rx_ack.seq : oldest_r;
  assign nack_acts = i_rx_nack.valid && (i_rx_nack.recovery != last_recovery_r) && in_window(
      i_rx_nack.seq, after_ack, next_r
  );
  assign oldest_nxt = nack_acts ? i_rx_nack.seq : after_ack;

  // Count cycles without progress while frames are outstanding
  always_comb begin
    timed_out = 1'b0;
    timer_nxt = timer_r + 12'd1;
    if (!i_link_up || i_replay_busy || trigger_r || soft_trigger_r || (oldest_nxt != oldest_r) ||
        (oldest_r == next_r)) begin
      timer_nxt = '0;
    end else if (timer_r >= i_ack_timeout) begin
      timed_out = 1'b1;
      timer_nxt = '0;
    end
  end

  // A NACK cuts the frame in progress, a timeout or lane switch waits for the frame boundary
  assign trigger_nxt = nack_acts;
  assign soft_trigger_nxt = !nack_acts && (timed_out || i_auto_switched);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      oldest_r <= '0;
      next_r <= '0;
      last_recovery_r <= '0;
      timer_r <= '0;
      trigger_r <= 1'b0;
      soft_trigger_r <= 1'b0;
    end else begin
      oldest_r <= oldest_nxt;
      if (i_number) begin
        next_r <= next_r + seq_t'(1);
      end
      if (i_rx_nack.valid) begin
        last_recovery_r <= i_rx_nack.recovery;
      end
      timer_r <= timer_nxt;
      trigger_r <= trigger_nxt;
      soft_trigger_r <= soft_trigger_nxt;
    end
  end

  assign o_oldest = oldest_r;
  assign o_next = next_r;
  assign o_trigger = trigger_r;
  assign o_soft_trigger = soft_trigger_r;

`ifndef SYNTHESIS
  // Keep each assertion to one expression on the next-state signals, because the
  // window proof reads them and Yosys takes no implication.

  // Never more than a retry buffer of frames outstanding
  a_window_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seq_t'(next_r - oldest_r) <= seq_t'(RETRY_SLOTS))
  else $error("more than %0d frames outstanding", RETRY_SLOTS);

  // A moves forward only, never past N
  a_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset) in_window(
      oldest_nxt, oldest_r, next_r
  ))
  else $error("A moves from %0d to %0d outside the window", oldest_r, oldest_nxt);

  // Only a NACK with a new recovery number cuts the frame in progress
  a_fresh_nack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      !trigger_nxt || (i_rx_nack.valid && i_rx_nack.recovery != last_recovery_r))
  else $error("frame cut without a fresh NACK");

  // Ignore an ACK outside the window
  // A stuck lane repeats its last word until two ALIGN positions pass without a pair,
  // so an old ACK can still arrive after a newer one has moved A past it.
  logic ack_outside;
  assign ack_outside = i_rx_ack.valid && !in_window(i_rx_ack.seq, oldest_r, next_r);

  a_ack_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      !ack_outside || nack_acts || oldest_nxt == oldest_r)
  else $error("ACK %0d outside the window moves A", i_rx_ack.seq);

  // Ignore a NACK outside the window that the ACK of its row leaves
  // A NACK outside the window can still carry a new recovery number, as when it shares
  // a row with a later ACK, so it is judged by its number alone.
  logic nack_outside;
  logic nack_replay;
  assign nack_outside = i_rx_nack.valid && !in_window(i_rx_nack.seq, after_ack, next_r);
  assign nack_replay  = trigger_nxt || (soft_trigger_nxt && !timed_out && !i_auto_switched);

  a_nack_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      !nack_outside || (oldest_nxt == after_ack && !nack_replay))
  else $error("NACK %0d outside the window moves A or starts a replay", i_rx_nack.seq);

  // Ignore a NACK with the last recovery number
  a_nack_stale :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      !(i_rx_nack.valid && i_rx_nack.recovery == last_recovery_r) ||
      (oldest_nxt == after_ack && !nack_replay))
  else $error("NACK %0d with the last recovery number moves A or starts a replay", i_rx_nack.seq);

  // Move N by numbering alone, whatever ACK and NACK carry
  seq_t next_numbered_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      next_numbered_r <= '0;
    end else begin
      next_numbered_r <= next_r + seq_t'(i_number);
    end
  end

  a_next_numbered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset) next_r == next_numbered_r)
  else $error("N moved to %0d where numbering gives %0d", next_r, next_numbered_r);

  // Count cycles with frames outstanding and A still
  // A new ACK_TIMEOUT applies from the cycle it arrives, so a count that saw it
  // change is not judged until the window next restarts it.
  seq_t        oldest_last_r;
  logic        switched_last_r;
  logic [11:0] timeout_last_r;
  logic [12:0] waited_r;
  logic        retimed_r;
  logic        window_still;

  assign window_still = i_rst_n && !i_link_reset && i_link_up && !i_replay_busy && !trigger_r &&
      !soft_trigger_r && oldest_r != next_r && oldest_r == oldest_last_r;

  always_ff @(posedge i_clk) begin
    oldest_last_r   <= oldest_r;
    switched_last_r <= i_auto_switched;
    timeout_last_r  <= i_ack_timeout;
    if (!window_still) begin
      waited_r  <= '0;
      retimed_r <= 1'b0;
    end else begin
      if (waited_r != '1) begin
        waited_r <= waited_r + 13'd1;
      end
      if (i_ack_timeout != timeout_last_r) begin
        retimed_r <= 1'b1;
      end
    end
  end

  // Replay a window without progress within ACK_TIMEOUT + 1 cycles
  a_timeout :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      retimed_r || waited_r <= 13'(timeout_last_r) + 13'd1)
  else $error("window without progress for %0d cycles", waited_r);

  // Replay at the frame boundary only after the ACK timeout or an automatic switch
  a_soft_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      !soft_trigger_r || switched_last_r || retimed_r || waited_r >= 13'(timeout_last_r))
  else $error("replay at the frame boundary after %0d cycles without a cause", waited_r);

`endif

endmodule
