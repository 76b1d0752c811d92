// Retry receiver sequence acceptance

module ldg_link_rx_seq
  import ldg_pkg::*;
#(
    parameter int LANES = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_reset,

    // Checked rows
    input logic                              i_valid,
    input logic                              i_sof_valid,
    input vc_t                               i_sof_vc,
    input logic                              i_sof_first,
    input logic                              i_sof_bcast,
    input seq_t                              i_sof_seq,
    input logic                              i_sof_good,
    input logic      [$clog2(LANES + 1)-1:0] i_count,
    input word_t     [            LANES-1:0] i_data,
    input logic                              i_end_valid,
    input end_kind_e                         i_end_kind,
    input logic                              i_crc_good,
    input logic                              i_damaged,

    // Frame events to the store unit
    input  logic i_resetting,
    input  logic i_start_blocked,
    output logic o_storing,
    output logic o_cut,
    output logic o_start,
    output logic o_row,
    output logic o_drop,
    output logic o_accept,
    output logic o_bcast,

    // ACK and NACK state
    output seq_t      o_expected,
    output logic      o_ack_due,
    output logic      o_recovering,
    output logic      o_recovery_start,
    output recovery_t o_recovery,
    input  logic      i_recovery_timeout,

    // Broadcast messages
    output logic                          o_bc_valid,
    output logic [BCAST_CHANNEL_BITS-1:0] o_bc_channel,
    output logic [   BCAST_DATA_BITS-1:0] o_bc_data,

    // Statistics
    output logic o_crc8_error,
    output logic o_crc16_error
);

  localparam int FRAME_WORDS = frame_words(LANES);
  localparam int COUNT_BITS = $clog2(LANES + 1);
  localparam int DUPLICATE_SPAN = 16;

  typedef enum logic [1:0] {
    FRAME_IDLE,
    FRAME_STORE,
    FRAME_DROP
  } frame_state_e;

  // Frame state
  frame_state_e state_r;
  frame_state_e state;
  seq_t expected_r;
  seq_t expected;
  logic recovering_r;
  recovery_t recovery_r;
  logic current_bcast_r;
  logic current_bcast;
  logic [6:0] current_words_r;
  logic [6:0] current_words;
  logic current_partial_r;
  logic current_partial;
  logic gap_damaged_r;
  logic gap_damaged;
  word_t [BCAST_FRAME_WORDS-1:0] bc_words_r;
  word_t [BCAST_FRAME_WORDS-1:0] bc_words;

  // Events of this cycle
  logic process_row;
  logic cut;
  logic start;
  logic row;
  logic drop;
  logic accept;
  logic ack_due;
  logic raise_enter;
  logic raise_new;
  logic recovery_start;
  logic crc8_error;
  logic crc16_error;
  logic bc_valid;

  // Rows wait while the link reset ends open packets
  assign process_row = i_valid && !i_resetting;

  // Frame state machine: SOF, then payload, then END of one row
  always_comb begin
    logic good;
    logic [6:0] words_before;

    state = state_r;
    expected = expected_r;
    current_bcast = current_bcast_r;
    current_words = current_words_r;
    current_partial = current_partial_r;
    gap_damaged = gap_damaged_r;
    bc_words = bc_words_r;
    cut = 1'b0;
    start = 1'b0;
    row = 1'b0;
    drop = 1'b0;
    accept = 1'b0;
    ack_due = 1'b0;
    raise_enter = 1'b0;
    raise_new = 1'b0;
    crc8_error = 1'b0;
    crc16_error = 1'b0;
    bc_valid = 1'b0;
    good = 1'b0;
    words_before = '0;

    // Restart the sequence at a link reset
    if (i_link_reset) begin
      state = FRAME_IDLE;
      expected = '0;
      gap_damaged = 1'b0;
    end

    if (process_row && !i_link_reset) begin

      // SOF: drop the frame it cuts, then judge the new one
      // A cut frame raises no recovery of its own. The transmitter cuts a frame when it acts on
      // a NACK, often after the receiver has already left that recovery, and a recovery raised
      // here would be acted on again and cut the next frame. A lost END still shows as a wrong
      // number at the next SOF.
      if (i_sof_valid) begin
        cut = state == FRAME_STORE;
        state = FRAME_DROP;
        gap_damaged = 1'b0;
        if (!i_sof_good) begin
          crc8_error = 1'b1;
          raise_new  = 1'b1;
        end else if (i_sof_seq == expected_r) begin
          if (i_damaged || (i_sof_bcast && (i_sof_vc != '0 || !i_sof_first))) begin
            raise_new = 1'b1;
          end else if (i_start_blocked) begin
            // Refuse the frame when the store queue has no room for its error end row,
            // so that the replay brings it back once the queue has drained.
            raise_new = 1'b1;
          end else begin
            state = FRAME_STORE;
            start = 1'b1;
            current_bcast = i_sof_bcast;
            current_words = '0;
            current_partial = 1'b0;
          end
        end else if (!i_damaged && seq_t'(expected_r - i_sof_seq) <= seq_t'(DUPLICATE_SPAN)) begin
          ack_due = 1'b1;
        end else begin
          raise_enter = 1'b1;
        end
      end

      // Frame words outside a frame
      // A SOF hit by a lane error arrives as a damaged word between frames, and the rest of its
      // frame follows without a SOF. Frame words after such damage are taken as that damaged SOF,
      // and the rest of the frame is dropped, so that it raises once.
      if (!i_sof_valid && state_r == FRAME_IDLE) begin
        if (i_end_valid || (i_count != '0 && !i_damaged)) begin
          if (gap_damaged_r || i_damaged) begin
            raise_new = 1'b1;
          end else begin
            raise_enter = 1'b1;
          end
          state = i_end_valid ? FRAME_IDLE : FRAME_DROP;
          gap_damaged = 1'b0;
        end else if (i_damaged) begin
          gap_damaged = 1'b1;
        end
      end

      // Damage inside a stored frame drops it at once
      if (state == FRAME_STORE && i_damaged) begin
        drop = 1'b1;
        raise_new = 1'b1;
        state = FRAME_DROP;
      end

      // Payload
      if (i_count != '0) begin
        if (state == FRAME_STORE) begin
          words_before = current_words;
          if (current_partial || (current_words + 7'(i_count) > 7'(FRAME_WORDS))) begin
            drop = 1'b1;
            raise_new = 1'b1;
            state = FRAME_DROP;
          end else begin
            row = 1'b1;
            for (int lane = 0; lane < LANES; lane++) begin
              for (int word = 0; word < BCAST_FRAME_WORDS; word++) begin
                if ((32'(words_before) + lane == word) && (lane < int'(i_count))) begin
                  bc_words[word] = i_data[lane];
                end
              end
            end
            current_words   = current_words + 7'(i_count);
            current_partial = i_count != COUNT_BITS'(LANES);
          end
        end
      end

      // END: accept a good frame, otherwise drop it
      if (i_end_valid) begin
        if (state == FRAME_STORE) begin
          good = i_crc_good && (i_end_kind != END_BAD) && (current_words != '0) &&
              !(i_end_kind == END_EOF && current_partial) &&
              !(current_bcast && (current_words != 7'(BCAST_FRAME_WORDS) ||
              i_end_kind != END_EOP || bc_words[0][31:BCAST_CHANNEL_BITS] != '0));
          if (good) begin
            accept   = 1'b1;
            ack_due  = 1'b1;
            expected = expected_r + seq_t'(1);
            bc_valid = current_bcast;
          end else begin
            crc16_error = !i_crc_good;
            drop = 1'b1;
            raise_new = 1'b1;
          end
          state = FRAME_IDLE;
        end else if (state == FRAME_DROP) begin
          state = FRAME_IDLE;
        end
      end
    end
  end

  // A good frame numbered E overrides a recovery raised earlier in its row
  assign recovery_start = !accept && !i_link_reset &&
      (raise_new || (raise_enter && !recovering_r) || i_recovery_timeout);

  // Frame and recovery state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= FRAME_IDLE;
      expected_r <= '0;
      recovering_r <= 1'b0;
      recovery_r <= '0;
      current_bcast_r <= 1'b0;
      current_words_r <= '0;
      current_partial_r <= 1'b0;
      gap_damaged_r <= 1'b0;
    end else begin
      state_r <= state;
      expected_r <= expected;
      current_bcast_r <= current_bcast;
      current_words_r <= current_words;
      current_partial_r <= current_partial;
      gap_damaged_r <= gap_damaged;
      if (i_link_reset) begin
        recovering_r <= 1'b0;
        recovery_r   <= '0;
      end else if (recovery_start) begin
        recovering_r <= 1'b1;
        recovery_r   <= recovery_r + recovery_t'(1);
      end else if (accept) begin
        recovering_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    bc_words_r <= bc_words;
  end

  // Side outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_bc_valid <= 1'b0;
      o_bc_channel <= '0;
      o_bc_data <= '0;
      o_crc8_error <= 1'b0;
      o_crc16_error <= 1'b0;
    end else begin
      o_bc_valid <= bc_valid;
      if (bc_valid) begin
        o_bc_channel <= bc_words[0][BCAST_CHANNEL_BITS-1:0];
        o_bc_data <= {bc_words[2], bc_words[1]};
      end
      o_crc8_error  <= crc8_error;
      o_crc16_error <= crc16_error;
    end
  end

  assign o_storing = state_r == FRAME_STORE;
  assign o_cut = cut;
  assign o_start = start;
  assign o_row = row;
  assign o_drop = drop;
  assign o_accept = accept;
  assign o_bcast = current_bcast;
  assign o_expected = expected_r;
  assign o_ack_due = ack_due;
  assign o_recovering = recovering_r;
  assign o_recovery_start = recovery_start;
  assign o_recovery = recovery_r;

`ifndef SYNTHESIS
  // Count the frames handed on since the link reset, and track the frame being received
  seq_t handed_next_r;
  seq_t frame_seq_r;
  logic frame_pending_r;
  logic frame_sof;
  logic frame_end;
  seq_t frame_seq;
  logic frame_pending;

  assign frame_sof = process_row && !i_link_reset && i_sof_valid;
  assign frame_end = process_row && !i_link_reset && i_end_valid;
  assign frame_seq = frame_sof ? i_sof_seq : frame_seq_r;
  assign frame_pending = frame_sof || frame_pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      handed_next_r <= '0;
      frame_seq_r <= '0;
      frame_pending_r <= 1'b0;
    end else begin
      if (accept) begin
        handed_next_r <= handed_next_r + seq_t'(1);
      end
      frame_seq_r <= frame_seq;
      frame_pending_r <= frame_pending && !frame_end;
    end
  end

  // Every frame handed on is the next in sequence
  a_next_in_sequence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !accept || frame_seq == handed_next_r)
  else $error("frame %0d handed on where %0d was next", frame_seq, handed_next_r);

  // A frame is handed on once, at the END after its own SOF
  a_handed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !accept || (frame_pending && frame_end))
  else $error("frame handed on without a SOF and END of its own");

  // ACK and NACK cover exactly the frames handed on
  a_acknowledged_handed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_expected == handed_next_r)
  else $error("ACK and NACK carry %0d after %0d frames handed on", o_expected, handed_next_r);

  // In recovery only frame E, a damaged SOF or the timeout starts a new recovery
  logic row_in;
  assign row_in = process_row && !i_link_reset;

  a_other_frame_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(row_in && recovering_r && !i_recovery_timeout && i_sof_valid && i_sof_good &&
      i_sof_seq != expected_r) || !recovery_start)
  else $error("new recovery for frame %0d while %0d is awaited", i_sof_seq, expected_r);

  a_dropped_frame_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(row_in && !i_recovery_timeout && !i_sof_valid && state_r == FRAME_DROP) ||
      !recovery_start)
  else $error("recovery raised inside a frame being dropped");

  a_damaged_sof :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(row_in && !i_sof_valid && state_r == FRAME_IDLE && (gap_damaged_r || i_damaged) &&
      (i_end_valid || (i_count != '0 && !i_damaged))) || recovery_start)
  else $error("frame words after a damaged SOF started no recovery");

  // At most one event ends a frame in a cycle
  a_one_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(accept && drop))
  else $error("frame accepted and dropped together");

  // Track whether the frame being received was taken for storing
  logic frame_taken_r;
  logic frame_taken;

  assign frame_taken = frame_sof ? start : frame_taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      frame_taken_r <= 1'b0;
    end else begin
      frame_taken_r <= frame_taken && !drop && !frame_end;
    end
  end

  // Take a frame for storing only as the next number
  a_start_in_sequence :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !start || (frame_sof && i_sof_seq == handed_next_r))
  else $error("frame %0d taken for storing where %0d was next", i_sof_seq, handed_next_r);

  // Store, drop and cut only inside a frame taken for storing
  a_rows_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(row || drop) || frame_taken)
  else $error("row stored or dropped outside a frame taken for storing");

  a_cut_in_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !cut || (frame_sof && frame_taken_r))
  else $error("frame cut with no frame being stored");

  // Track frames from a SOF or stray frame words to their END, and damage between frames
  logic frame_open_r;
  logic frame_awaited_r;
  logic between_damaged_r;
  logic awaited_sof;
  logic stray_words;

  assign awaited_sof = frame_sof && i_sof_good && i_sof_seq == handed_next_r;
  assign stray_words = row_in && !i_sof_valid && !frame_open_r &&
      (i_end_valid || (i_count != '0 && !i_damaged));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      frame_open_r <= 1'b0;
      frame_awaited_r <= 1'b0;
      between_damaged_r <= 1'b0;
    end else if (row_in) begin
      if (i_sof_valid || stray_words) begin
        frame_open_r <= !i_end_valid;
        frame_awaited_r <= awaited_sof && !i_end_valid;
        between_damaged_r <= 1'b0;
      end else if (frame_open_r) begin
        frame_open_r <= !i_end_valid;
        frame_awaited_r <= frame_awaited_r && !i_end_valid;
      end else if (i_damaged) begin
        between_damaged_r <= 1'b1;
      end
    end
  end

  // In recovery a new recovery needs frame E, a damaged SOF or the timeout
  a_new_recovery_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(recovery_start && recovering_r) || i_recovery_timeout ||
      (frame_sof && (!i_sof_good || awaited_sof)) || (row_in && !i_sof_valid && frame_awaited_r) ||
      (stray_words && (between_damaged_r || i_damaged)))
  else $error("new recovery without frame %0d, a damaged SOF or the timeout", handed_next_r);
`endif

endmodule
