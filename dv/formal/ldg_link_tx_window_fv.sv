// Retry window proof harness

module ldg_link_tx_window_fv
  import ldg_pkg::*;
(
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_link_reset,
    input logic         i_link_up,
    input logic         i_auto_switched,
    input logic  [11:0] i_ack_timeout,
    input ack_t         i_rx_ack,
    input nack_t        i_rx_nack,
    input logic         i_number,
    input logic         i_replay_busy
);

  seq_t            oldest;
  seq_t            next;
  logic            trigger;
  logic            soft_trigger;
  logic            started_r = 1'b0;
  logic      [3:0] timeout_r;
  seq_t            last_oldest_r;
  seq_t            last_next_r;
  logic            last_fresh_nack_r;
  recovery_t       last_recovery_r;
  logic      [4:0] waited_r;
  logic            in_reset;
  logic            was_reset_r;
  ack_t            last_ack_r;
  nack_t           last_nack_r;
  logic            last_number_r;
  logic            last_switched_r;
  logic            ack_inside;
  seq_t            after_ack;
  logic            nack_inside;
  logic            nack_cuts;
  seq_t            numbered_next;

  // Distance test for the window from oldest to next, both included
  function automatic logic in_window(seq_t seq, seq_t oldest, seq_t next);
    return seq_t'(seq - oldest) <= seq_t'(next - oldest);
  endfunction

  ldg_link_tx_window u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_link_reset   (i_link_reset),
      .i_link_up      (i_link_up),
      .i_auto_switched(i_auto_switched),
      .i_ack_timeout  (i_ack_timeout),
      .i_rx_ack       (i_rx_ack),
      .i_rx_nack      (i_rx_nack),
      .i_number       (i_number),
      .i_replay_busy  (i_replay_busy),
      .o_oldest       (oldest),
      .o_next         (next),
      .o_trigger      (trigger),
      .o_soft_trigger (soft_trigger)
  );

  assign in_reset = !i_rst_n || i_link_reset;

  // Start in reset, with an ACK timeout of up to 15 cycles chosen at the start
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!started_r) begin
      timeout_r <= i_ack_timeout[3:0];
    end
  end

  // Frames are numbered only into a free slot, and ACK and NACK carry any number
  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    assume (i_ack_timeout == 12'(started_r ? timeout_r : i_ack_timeout[3:0]));
    if (i_number) begin
      assume (seq_t'(next - oldest) < seq_t'(RETRY_SLOTS));
    end
  end

  // Remember the last cycle
  always_ff @(posedge i_clk) begin
    was_reset_r   <= in_reset;
    last_oldest_r <= oldest;
    last_next_r   <= next;
    last_ack_r    <= i_rx_ack;
    last_nack_r   <= i_rx_nack;
    last_number_r <= i_number;
    last_switched_r <= i_auto_switched;
    if (in_reset) begin
      last_fresh_nack_r <= 1'b0;
      last_recovery_r   <= '0;
    end else begin
      last_fresh_nack_r <= i_rx_nack.valid && (i_rx_nack.recovery != last_recovery_r);
      if (i_rx_nack.valid) begin
        last_recovery_r <= i_rx_nack.recovery;
      end
    end
  end

  // Count cycles with frames outstanding and nothing moving
  always_ff @(posedge i_clk) begin
    if (in_reset || !i_link_up || i_replay_busy || trigger || soft_trigger || oldest == next ||
        oldest != last_oldest_r) begin
      waited_r <= '0;
    end else if (waited_r != '1) begin
      waited_r <= waited_r + 5'd1;
    end
  end

  // Judge last cycle's ACK and NACK against last cycle's window, the ACK first
  assign ack_inside = last_ack_r.valid && in_window(last_ack_r.seq, last_oldest_r, last_next_r);
  assign after_ack = ack_inside ? last_ack_r.seq : last_oldest_r;
  assign nack_inside = last_nack_r.valid && in_window(last_nack_r.seq, after_ack, last_next_r);
  assign nack_cuts = nack_inside && last_fresh_nack_r;
  assign numbered_next = last_number_r ? seq_t'(last_next_r + seq_t'(1)) : last_next_r;

  always_comb begin
    if (started_r && i_rst_n && !was_reset_r && !in_reset) begin
      // The harness and the unit hold the same last recovery number
      a_recovery_copy : assert (last_recovery_r == u_dut.last_recovery_r);

      // Never more than the retry buffer outstanding
      a_window : assert (seq_t'(next - oldest) <= seq_t'(RETRY_SLOTS));

      // The oldest frame moves forward only, never past the newest
      a_forward : assert (seq_t'(oldest - last_oldest_r) <= seq_t'(last_next_r - last_oldest_r));

      // Only a NACK with a new recovery number cuts the frame in progress
      a_fresh_nack : assert (!trigger || last_fresh_nack_r);

      // An ACK outside the window leaves A and N, unless a NACK cuts in the same row
      a_ack_outside :
      assert (!last_ack_r.valid || ack_inside || nack_cuts ||
              (oldest == last_oldest_r && next == numbered_next));

      // A NACK outside the window left by the ACK leaves A and N and cuts nothing
      a_nack_outside :
      assert (!last_nack_r.valid || nack_inside ||
              (oldest == after_ack && next == numbered_next && !trigger));

      // So does a NACK with the last recovery number
      a_nack_stale :
      assert (!last_nack_r.valid || last_fresh_nack_r ||
              (oldest == after_ack && next == numbered_next && !trigger));

      // A window that makes no progress is replayed after the ACK timeout
      a_timeout : assert (waited_r <= 5'(timeout_r) + 5'd1);

      // A replay at the frame boundary needs the ACK timeout or an automatic switch
      a_soft_cause : assert (!soft_trigger || last_switched_r || waited_r >= 5'(timeout_r));
    end
  end

endmodule
