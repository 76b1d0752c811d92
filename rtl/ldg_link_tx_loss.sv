// Retry layer transmitter loss counting

module ldg_link_tx_loss
  import ldg_pkg::*;
  import ldg_link_tx_pkg::*;
#(
    parameter int VCS = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_reset,

    // Retry window
    input seq_t i_oldest,
    input seq_t i_next,

    // Rows in flight and the transmit buffer's failure flag of the returning row
    input issue_t i_issue,
    input issue_t i_p1,
    input issue_t i_p2,
    input logic   i_txb_rd_fail,

    // Return stage
    input issue_t                      i_s3,
    input logic                        i_s3_keep,
    input logic                        i_fail_event,
    input logic      [  SLOT_BITS-1:0] i_s3_slot,
    input logic                        i_s3_frame_end,
    input logic                        i_s3_bcast,
    input end_kind_e                   i_s3_end_kind,
    input logic                        i_s3_fail,
    input logic                        i_s3_held_end,
    input logic      [        VCS-1:0] i_fail_active,
    input logic      [        VCS-1:0] i_fail_epoch,
    input vc_t       [RETRY_SLOTS-1:0] i_slot_vc,

    output logic [VCS-1:0][DROP_COUNT_BITS-1:0] o_txb_ends_acked,
    output logic [DROP_COUNT_BITS-1:0] o_drop_tx_reset
);

  // Read one VC's bit of a per-VC vector
  function automatic logic vc_bit(logic [VCS-1:0] bits, vc_t vc);
    logic value;
    value = 1'b0;
    for (int index = 0; index < VCS; index++) begin
      if (vc == vc_t'(index)) begin
        value = bits[index];
      end
    end
    return value;
  endfunction

  // Only the row description fields that mark a packet end are read here
  /* verilator lint_off UNUSEDSIGNAL */
  issue_t issue;
  issue_t p1_r;
  issue_t p2_r;
  issue_t s3_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic s3_new;
  logic [RETRY_SLOTS-1:0] packet_end_r;
  logic [RETRY_SLOTS-1:0] window_mask;
  logic [3:0] flight_end;
  logic [DROP_COUNT_BITS-1:0] drop_count;
  logic [DROP_COUNT_BITS-1:0] drop_count_r;
  logic [RETRY_SLOTS-1:0] held_end_r;
  seq_t acked_from_r;
  logic [RETRY_SLOTS-1:0] retire_mask;
  logic [VCS-1:0][DROP_COUNT_BITS-1:0] ends_acked;
  logic [VCS-1:0][DROP_COUNT_BITS-1:0] ends_acked_r;

  assign issue  = i_issue;
  assign p1_r   = i_p1;
  assign p2_r   = i_p2;
  assign s3_r   = i_s3;
  assign s3_new = s3_r.source != SOURCE_RTB;

  // Record which new frames end a packet, and which of those ends the transmit buffer holds
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      packet_end_r <= '0;
      held_end_r   <= '0;
    end else if (i_s3_keep && s3_new && (s3_r.row == '0 || i_s3_frame_end)) begin
      packet_end_r[i_s3_slot] <= i_s3_frame_end && !i_s3_bcast && (i_s3_end_kind != END_EOF);
      held_end_r[i_s3_slot]   <= i_s3_frame_end && (s3_r.source == SOURCE_TXB) && i_s3_held_end;
    end
  end

  // Count packets whose end has left the transmit buffer but is not acknowledged
  // A packet with a frame still unacknowledged has its end frame unacknowledged too,
  // because ACKs are cumulative, so each lost packet shows as one end frame. Ends
  // of numbered frames sit in the slots of the window, and the rest are still in
  // the read pipeline. A packet whose end is still in the transmit buffer is
  // counted there.
  // Keep the slot distance unsigned. A signed one widens with its sign, which
  // would drop the slots 8 to 15 past A from the window.
  always_comb begin
    logic [SLOT_BITS-1:0] distance;
    for (int slot = 0; slot < RETRY_SLOTS; slot++) begin
      distance = SLOT_BITS'(unsigned'(slot)) - i_oldest[SLOT_BITS-1:0];
      window_mask[slot] = 7'(distance) < 7'(seq_t'(i_next - i_oldest));
    end
  end

  always_comb begin
    flight_end[0] = issue.valid && issue.source == SOURCE_TXB && issue.last_ahead &&
        !(p2_r.valid && p2_r.source == SOURCE_TXB && i_txb_rd_fail && p2_r.vc == issue.vc);
    flight_end[1] = p1_r.valid && p1_r.source == SOURCE_TXB && p1_r.last_ahead &&
        !(p2_r.valid && p2_r.source == SOURCE_TXB && i_txb_rd_fail && p2_r.vc == p1_r.vc) &&
        !(i_fail_event && s3_r.vc == p1_r.vc) &&
        !(vc_bit(i_fail_active, p1_r.vc) && p1_r.epoch == vc_bit(i_fail_epoch, p1_r.vc));
    flight_end[2] = p2_r.valid && p2_r.source == SOURCE_TXB && (p2_r.last_ahead || i_txb_rd_fail) &&
        !(i_fail_event && s3_r.vc == p2_r.vc) &&
        !(vc_bit(i_fail_active, p2_r.vc) && p2_r.epoch == vc_bit(i_fail_epoch, p2_r.vc));
    flight_end[3] = i_s3_keep && s3_r.source == SOURCE_TXB && (s3_r.last_ahead || i_s3_fail);
    drop_count = DROP_COUNT_BITS'($countones(packet_end_r & window_mask)) +
        DROP_COUNT_BITS'($countones(flight_end));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_count_r <= '0;
    end else begin
      drop_count_r <= i_link_reset ? drop_count : '0;
    end
  end

  assign o_drop_tx_reset = drop_count_r;

  // Retire buffer packet ends as A passes their frames
  // At a link-reset pulse every end in the window, and one at the return
  // stage, retires too, because the count above has taken it. Ends still in
  // the read pipeline are retired by the buffer itself.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      acked_from_r <= '0;
    end else begin
      acked_from_r <= i_oldest;
    end
  end

  always_comb begin
    logic [SLOT_BITS-1:0] distance;
    seq_t span;
    span = i_link_reset ? seq_t'(i_next - acked_from_r) : seq_t'(i_oldest - acked_from_r);
    for (int slot = 0; slot < RETRY_SLOTS; slot++) begin
      distance = SLOT_BITS'(unsigned'(slot)) - acked_from_r[SLOT_BITS-1:0];
      retire_mask[slot] = held_end_r[slot] && (7'(distance) < 7'(span));
    end
    for (int vc = 0; vc < VCS; vc++) begin
      ends_acked[vc] = DROP_COUNT_BITS'(i_link_reset && i_s3_keep && (s3_r.source == SOURCE_TXB) &&
                                        i_s3_held_end && (s3_r.vc == vc_t'(vc)));
      for (int slot = 0; slot < RETRY_SLOTS; slot++) begin
        ends_acked[vc] = ends_acked[vc] +
            DROP_COUNT_BITS'(retire_mask[slot] && (i_slot_vc[slot] == vc_t'(vc)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ends_acked_r <= '0;
    end else begin
      ends_acked_r <= ends_acked;
    end
  end

  assign o_txb_ends_acked = ends_acked_r;

`ifndef SYNTHESIS
  // The drop mask covers exactly the frames from A to N
  // A retired end lies behind A, or in the window at a link-reset pulse
  a_retire_span :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seq_t'(i_oldest - acked_from_r) <= seq_t'(RETRY_SLOTS) &&
      (!i_link_reset || seq_t'(i_next - acked_from_r) <= seq_t'(RETRY_SLOTS)))
  else $error("retired span from %0d to A %0d and N %0d", acked_from_r, i_oldest, i_next);

  a_window_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset) $countones(
      window_mask
  ) == int'(seq_t'(i_next - i_oldest)))
  else
    $error(
        "window mask of %0d slots for %0d frames",
        $countones(
            window_mask
        ),
        seq_t'(i_next - i_oldest)
    );
`endif

endmodule
