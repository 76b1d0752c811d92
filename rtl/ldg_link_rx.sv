// Retry layer receiver

module ldg_link_rx
  import ldg_pkg::*;
#(
    parameter int LANES = 4,
    parameter int VCS   = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_reset,
    input logic i_link_up,
    input logic [7:0] i_ack_gap,
    input logic [7:0] i_nack_repeat,
    input logic [11:0] i_recovery_timeout,
    input logic [11:0] i_fct_refresh,
    input logic [5:0] i_frame_rows,

    // Rows from the multi-lane layer
    input logic                          i_row_valid,
    input logic                          i_row_sof_valid,
    input word_t                         i_row_sof,
    input logic  [$clog2(LANES + 1)-1:0] i_row_count,
    input word_t [            LANES-1:0] i_row_data,
    input logic                          i_row_end_valid,
    input word_t                         i_row_end,
    input logic                          i_row_damaged,

    // Requests to the transmitter
    output logic      o_ack_request,
    output seq_t      o_ack_seq,
    input  logic      i_ack_taken,
    output logic      o_nack_request,
    output seq_t      o_nack_seq,
    output recovery_t o_nack_recovery,
    input  logic      i_nack_taken,
    output logic      o_fct_request,
    output vc_t       o_fct_vc,
    output credit_t   o_fct_limit,
    input  logic      i_fct_taken,

    // Receive VC buffer
    output logic                                o_wr_valid,
    output vc_t                                 o_wr_vc,
    output word_t   [                LANES-1:0] o_wr_data,
    output logic                                o_wr_last,
    output logic    [$clog2(LANES * 4 + 1)-1:0] o_wr_bytes,
    output logic                                o_wr_error,
    output logic                                o_commit,
    output logic                                o_rewind,
    output vc_t                                 o_frame_vc,
    output logic                                o_free_valid,
    output vc_t                                 o_free_vc,
    output logic    [                      5:0] o_free_rows,
    input  credit_t [                  VCS-1:0] i_credit_limit,
    input  logic    [                  VCS-1:0] i_emptied,

    // Broadcast messages
    output logic                          o_bc_valid,
    output logic [BCAST_CHANNEL_BITS-1:0] o_bc_channel,
    output logic [   BCAST_DATA_BITS-1:0] o_bc_data,

    // Statistics
    output logic o_crc8_error,
    output logic o_crc16_error,
    output logic o_drop_continuation,
    output logic o_drop_rx_reset
);

  localparam int FRAME_WORDS = frame_words(LANES);
  localparam int COUNT_BITS = $clog2(LANES + 1);
  localparam int ROW_BYTES_BITS = $clog2(LANES * BYTES_PER_WORD + 1);
  localparam int QUEUE_DEPTH = 4;
  localparam int FILL_BITS = $clog2(QUEUE_DEPTH + 1);
  localparam int CANDIDATES = 5;
  localparam int DUPLICATE_SPAN = 16;

  typedef enum logic [1:0] {
    FRAME_IDLE,
    FRAME_STORE,
    FRAME_DROP
  } frame_state_e;

  // One write, commit or rewind for the receive buffer
  typedef struct packed {
    logic write;
    vc_t wr_vc;
    word_t [LANES-1:0] data;
    logic last;
    logic [ROW_BYTES_BITS-1:0] bytes;
    logic error;
    logic commit;
    logic rewind;
    vc_t frame_vc;
  } op_t;

  localparam int OP_BITS = $bits(op_t);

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

  // One-hot of a VC
  function automatic logic [VCS-1:0] vc_mask(vc_t vc);
    logic [VCS-1:0] mask;
    for (int index = 0; index < VCS; index++) begin
      mask[index] = vc == vc_t'(index);
    end
    return mask;
  endfunction

  // Word stage, beside the first half of the CRC-16
  logic w_valid_r;
  logic w_sof_valid_r;
  word_t w_sof_r;
  logic [COUNT_BITS-1:0] w_count_r;
  word_t [LANES-1:0] w_data_r;
  logic w_end_valid_r;
  end_kind_e w_end_kind_r;
  logic [1:0] w_end_last_bytes_m1_r;
  logic [15:0] w_end_crc_r;
  logic w_damaged_r;
  logic [15:0] crc_end;

  // Check stage
  // The code and CRC-8 bytes of the SOF are checked on the whole word
  /* verilator lint_off UNUSEDSIGNAL */
  sof_word_t row_sof;
  /* verilator lint_on UNUSEDSIGNAL */
  logic c_valid_r;
  logic c_sof_valid_r;
  vc_t c_sof_vc_r;
  logic c_sof_first_r;
  logic c_sof_bcast_r;
  seq_t c_sof_seq_r;
  logic c_sof_good_r;
  logic [COUNT_BITS-1:0] c_count_r;
  word_t [LANES-1:0] c_data_r;
  logic c_end_valid_r;
  end_kind_e c_end_kind_r;
  logic [1:0] c_end_last_bytes_m1_r;
  logic c_crc_good_r;
  logic c_damaged_r;

  // Frame state
  frame_state_e state_r;
  frame_state_e state;
  seq_t expected_r;
  seq_t expected;
  logic recovering_r;
  recovery_t recovery_r;
  vc_t current_vc_r;
  vc_t current_vc;
  logic current_bcast_r;
  logic current_bcast;
  logic current_store_r;
  logic current_store;
  logic current_continuation_r;
  logic current_continuation;
  logic [6:0] current_words_r;
  logic [6:0] current_words;
  logic [5:0] current_rows_r;
  logic [5:0] current_rows;
  logic current_partial_r;
  logic current_partial;
  logic current_written_r;
  logic current_written;
  word_t [BCAST_FRAME_WORDS-1:0] bc_words_r;
  word_t [BCAST_FRAME_WORDS-1:0] bc_words;
  logic [VCS-1:0] open_r;
  logic [VCS-1:0] open;
  logic [VCS-1:0] discard_r;
  logic [VCS-1:0] discard;
  logic [VCS-1:0] reset_pending_r;
  logic [VCS-1:0] reset_pending;
  logic [VCS-1:0] reset_rewind_r;
  logic [VCS-1:0] reset_rewind;
  logic [VCS-1:0] buffer_open_r;
  logic [VCS-1:0] buffer_open;

  // Row held until the next one shows whether it ends the packet
  logic hold_valid_r;
  logic hold_valid;
  logic hold_final_r;
  logic hold_final;
  vc_t hold_vc_r;
  vc_t hold_vc;
  word_t [LANES-1:0] hold_data_r;
  word_t [LANES-1:0] hold_data;
  logic [COUNT_BITS-1:0] hold_count_r;
  logic [COUNT_BITS-1:0] hold_count;
  logic hold_last_r;
  logic hold_last;
  logic hold_error_r;
  logic hold_error;
  logic [ROW_BYTES_BITS-1:0] hold_bytes_r;
  logic [ROW_BYTES_BITS-1:0] hold_bytes;

  // Events of this cycle
  op_t [CANDIDATES-1:0] candidate;
  logic [CANDIDATES-1:0] candidate_valid;
  logic [1:0] push;
  logic [1:0][OP_BITS-1:0] push_data;
  logic [FILL_BITS-1:0] queue_fill;
  logic queue_valid;
  logic [OP_BITS-1:0] queue_data;
  op_t queue_op;
  logic raise_enter;
  logic raise_new;
  logic recovery_timeout;
  logic recovery_start;
  logic accept;
  logic ack_due;
  logic crc8_error;
  logic crc16_error;
  logic drop_continuation;
  logic drop_rx_reset;
  logic free_valid;
  logic [5:0] free_rows;
  logic bc_valid;
  logic process_row;

  // Chain the CRC-16 as rows arrive, in a word stage and a combine stage
  ldg_crc16_row #(
      .LANES(LANES)
  ) u_crc (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_row_valid),
      .i_sof_valid(i_row_sof_valid),
      .i_sof(i_row_sof),
      .i_data(i_row_data),
      .i_count(i_row_count),
      .i_end(i_row_end[15:0]),
      .o_crc_end(crc_end)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
      c_valid_r <= 1'b0;
    end else begin
      w_valid_r <= i_row_valid && !i_link_reset;
      c_valid_r <= w_valid_r && !i_link_reset;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_row_valid) begin
      w_sof_valid_r <= i_row_sof_valid;
      w_sof_r <= i_row_sof;
      w_count_r <= i_row_count;
      w_data_r <= i_row_data;
      w_end_valid_r <= i_row_end_valid;
      w_end_kind_r <= end_kind_e'(i_row_end[15:14]);
      w_end_last_bytes_m1_r <= i_row_end[9:8];
      w_end_crc_r <= {i_row_end[23:16], i_row_end[31:24]};
      w_damaged_r <= i_row_damaged;
    end
  end

  // Check the SOF and the CRC-16
  assign row_sof = sof_word_t'(w_sof_r);

  always_ff @(posedge i_clk) begin
    if (w_valid_r) begin
      c_sof_valid_r <= w_sof_valid_r;
      c_sof_vc_r <= row_sof.vc;
      c_sof_first_r <= row_sof.first;
      c_sof_bcast_r <= row_sof.bcast;
      c_sof_seq_r <= row_sof.seq;
      c_sof_good_r <= (w_sof_r[7:0] == CODE_SOF) && crc8_ok(w_sof_r);
      c_count_r <= w_count_r;
      c_data_r <= w_data_r;
      c_end_valid_r <= w_end_valid_r;
      c_end_kind_r <= w_end_kind_r;
      c_end_last_bytes_m1_r <= w_end_last_bytes_m1_r;
      c_crc_good_r <= crc_end == w_end_crc_r;
      c_damaged_r <= w_damaged_r;
    end
  end

  // Rows wait while the link reset ends open packets
  assign process_row = c_valid_r && (reset_pending_r == '0) && (reset_rewind_r == '0);

  // Frame state machine: SOF, then payload, then END of one row
  always_comb begin
    op_t op;
    logic good;
    logic first_open;
    logic [6:0] words_before;

    op = '0;
    state = state_r;
    expected = expected_r;
    current_vc = current_vc_r;
    current_bcast = current_bcast_r;
    current_store = current_store_r;
    current_continuation = current_continuation_r;
    current_words = current_words_r;
    current_rows = current_rows_r;
    current_partial = current_partial_r;
    current_written = current_written_r;
    bc_words = bc_words_r;
    open = open_r;
    discard = discard_r;
    reset_pending = reset_pending_r;
    reset_rewind = reset_rewind_r;
    hold_valid = hold_valid_r;
    hold_final = hold_final_r;
    hold_vc = hold_vc_r;
    hold_data = hold_data_r;
    hold_count = hold_count_r;
    hold_last = hold_last_r;
    hold_error = hold_error_r;
    hold_bytes = hold_bytes_r;
    candidate = '0;
    candidate_valid = '0;
    raise_enter = 1'b0;
    raise_new = 1'b0;
    accept = 1'b0;
    ack_due = 1'b0;
    crc8_error = 1'b0;
    crc16_error = 1'b0;
    drop_continuation = 1'b0;
    drop_rx_reset = 1'b0;
    free_valid = 1'b0;
    free_rows = '0;
    bc_valid = 1'b0;
    good = 1'b0;
    first_open = 1'b0;
    words_before = '0;

    // Write the last row of the frame that ended in the previous row
    if (hold_final_r) begin
      op = '0;
      op.write = 1'b1;
      op.wr_vc = hold_vc_r;
      op.data = hold_data_r;
      op.last = hold_last_r;
      op.bytes = hold_bytes_r;
      op.error = hold_error_r;
      op.commit = 1'b1;
      op.frame_vc = hold_vc_r;
      candidate[0] = op;
      candidate_valid[0] = 1'b1;
      hold_valid = 1'b0;
      hold_final = 1'b0;
    end

    // Stop storing a VC emptied by a user-domain reset
    // A first frame cut here had no row in the buffer when it was emptied, so
    // its packet is counted now. A continuation's packet was counted with its
    // stored rows.
    for (int vc = 0; vc < VCS; vc++) begin
      if (i_emptied[vc]) begin
        if (state == FRAME_STORE && current_store && current_vc == vc_t'(vc)) begin
          drop_rx_reset = !open[vc];
          if (current_written) begin
            op = '0;
            op.rewind = 1'b1;
            op.frame_vc = current_vc;
            candidate[1] = op;
            candidate_valid[1] = 1'b1;
          end
          hold_valid = 1'b0;
          current_store = 1'b0;
          current_written = 1'b0;
          discard[vc] = 1'b1;
        end
        if (open[vc]) begin
          discard[vc] = 1'b1;
        end
        open[vc] = 1'b0;
      end
    end

    // Link reset: drop every write not yet made, rewind every VC, then end the open packets
    // The buffer re-bases its credit on the committed rows in the reset cycle, so a frame
    // still waiting in the queue is dropped rather than committed afterwards.
    if (i_link_reset) begin
      candidate_valid = '0;
      hold_valid = 1'b0;
      hold_final = 1'b0;
      reset_rewind = '1;
      reset_pending = buffer_open;
      open = '0;
      discard = '0;
      state = FRAME_IDLE;
      expected = '0;
    end else if (reset_rewind_r != '0) begin
      for (int vc = VCS - 1; vc >= 0; vc--) begin
        if (reset_rewind_r[vc]) begin
          op = '0;
          op.rewind = 1'b1;
          op.frame_vc = vc_t'(vc);
          candidate[2] = op;
        end
      end
      candidate_valid[2] = 1'b1;
      reset_rewind = reset_rewind_r & (reset_rewind_r - VCS'(1));
    end else if (reset_pending_r != '0 && queue_fill <= FILL_BITS'(QUEUE_DEPTH - 2)) begin
      for (int vc = VCS - 1; vc >= 0; vc--) begin
        if (reset_pending_r[vc]) begin
          op = '0;
          op.write = 1'b1;
          op.wr_vc = vc_t'(vc);
          op.last = 1'b1;
          op.error = 1'b1;
          op.commit = 1'b1;
          op.frame_vc = vc_t'(vc);
          candidate[2] = op;
        end
      end
      candidate_valid[2] = 1'b1;
      drop_rx_reset = 1'b1;
      reset_pending = reset_pending_r & (reset_pending_r - VCS'(1));
    end

    if (process_row && !i_link_reset) begin

      // SOF: drop the frame it cuts, then judge the new one
      // A cut frame raises no recovery of its own. The transmitter cuts a frame when it acts on
      // a NACK, often after the receiver has already left that recovery, and a recovery raised
      // here would be acted on again and cut the next frame. A lost END still shows as a wrong
      // number at the next SOF.
      if (c_sof_valid_r) begin
        if (state == FRAME_STORE) begin
          if (current_store && current_written) begin
            op = '0;
            op.rewind = 1'b1;
            op.frame_vc = current_vc;
            candidate[1] = op;
            candidate_valid[1] = 1'b1;
          end
          hold_valid = 1'b0;
        end
        state = FRAME_DROP;
        if (c_damaged_r || !c_sof_good_r) begin
          crc8_error = !c_sof_good_r;
          raise_new  = 1'b1;
        end else if (c_sof_seq_r == expected_r) begin
          if (c_sof_bcast_r && (c_sof_vc_r != '0 || !c_sof_first_r)) begin
            raise_new = 1'b1;
          end else begin
            first_open = !c_sof_bcast_r && c_sof_first_r && vc_bit(open, c_sof_vc_r);
            if (first_open && queue_fill > FILL_BITS'(QUEUE_DEPTH - 3)) begin
              // Refuse the frame when the queue has no room for the extra row,
              // so that the replay brings it back once the queue has drained.
              raise_new = 1'b1;
            end else begin
              state = FRAME_STORE;
              current_vc = c_sof_vc_r;
              current_bcast = c_sof_bcast_r;
              current_store = !c_sof_bcast_r &&
                  (c_sof_first_r || (vc_bit(open, c_sof_vc_r) && !vc_bit(discard, c_sof_vc_r)));
              current_continuation = !c_sof_bcast_r && !c_sof_first_r &&
                  (!vc_bit(open, c_sof_vc_r) || vc_bit(discard, c_sof_vc_r));
              current_words = '0;
              current_rows = '0;
              current_partial = 1'b0;
              current_written = 1'b0;
              if (first_open) begin
                op = '0;
                op.write = 1'b1;
                op.wr_vc = c_sof_vc_r;
                op.last = 1'b1;
                op.error = 1'b1;
                op.commit = 1'b1;
                op.frame_vc = c_sof_vc_r;
                candidate[2] = op;
                candidate_valid[2] = 1'b1;
                drop_rx_reset = 1'b1;
                open = open & ~vc_mask(c_sof_vc_r);
              end
            end
          end
        end else if (seq_t'(expected_r - c_sof_seq_r) != '0 &&
                     seq_t'(expected_r - c_sof_seq_r) <= seq_t'(DUPLICATE_SPAN)) begin
          ack_due = 1'b1;
        end else begin
          raise_enter = 1'b1;
        end
      end

      // Damage inside a stored frame drops it at once
      if (state == FRAME_STORE && c_damaged_r) begin
        if (current_store && current_written) begin
          op = '0;
          op.rewind = 1'b1;
          op.frame_vc = current_vc;
          candidate[4] = op;
          candidate_valid[4] = 1'b1;
        end
        hold_valid = 1'b0;
        raise_new = 1'b1;
        state = FRAME_DROP;
      end

      // Payload
      if (c_count_r != '0) begin
        if (state == FRAME_STORE) begin
          words_before = current_words;
          if (current_partial || (current_words + 7'(c_count_r) > 7'(FRAME_WORDS))) begin
            if (current_store && current_written) begin
              op = '0;
              op.rewind = 1'b1;
              op.frame_vc = current_vc;
              candidate[4] = op;
              candidate_valid[4] = 1'b1;
            end
            hold_valid = 1'b0;
            raise_new = 1'b1;
            state = FRAME_DROP;
          end else begin
            if (current_store) begin
              if (hold_valid) begin
                op = '0;
                op.write = 1'b1;
                op.wr_vc = hold_vc;
                op.data = hold_data;
                op.bytes = ROW_BYTES_BITS'(LANES * BYTES_PER_WORD);
                candidate[3] = op;
                candidate_valid[3] = 1'b1;
                current_written = 1'b1;
              end
              hold_valid = 1'b1;
              hold_vc = current_vc;
              hold_data = c_data_r;
              hold_count = c_count_r;
            end
            for (int lane = 0; lane < LANES; lane++) begin
              for (int word = 0; word < BCAST_FRAME_WORDS; word++) begin
                if ((32'(words_before) + lane == word) && (lane < int'(c_count_r))) begin
                  bc_words[word] = c_data_r[lane];
                end
              end
            end
            current_words = current_words + 7'(c_count_r);
            current_rows = current_rows + 6'd1;
            current_partial = c_count_r != COUNT_BITS'(LANES);
          end
        end else if (state == FRAME_IDLE && !c_damaged_r) begin
          raise_enter = 1'b1;
        end
      end

      // END: commit a good frame, otherwise drop it
      if (c_end_valid_r) begin
        if (state == FRAME_STORE) begin
          good = c_crc_good_r && (c_end_kind_r != END_BAD) && (current_words != '0) &&
              !(c_end_kind_r == END_EOF && current_partial) &&
              !(current_bcast && (current_words != 7'(BCAST_FRAME_WORDS) ||
              c_end_kind_r != END_EOP || bc_words[0][31:BCAST_CHANNEL_BITS] != '0));
          if (good) begin
            accept   = 1'b1;
            ack_due  = 1'b1;
            expected = expected_r + seq_t'(1);
            if (current_store) begin
              hold_final = 1'b1;
              hold_last = c_end_kind_r != END_EOF;
              hold_error = c_end_kind_r == END_EEP;
              hold_bytes = (c_end_kind_r == END_EOF) ? ROW_BYTES_BITS'(LANES * BYTES_PER_WORD) :
                  ROW_BYTES_BITS'({hold_count, 2'b00}) - ROW_BYTES_BITS'(3) +
                  ROW_BYTES_BITS'(c_end_last_bytes_m1_r);
              open = (open & ~vc_mask(current_vc)) |
                  (c_end_kind_r == END_EOF ? vc_mask(current_vc) : '0);
              discard = (discard & ~vc_mask(current_vc)) |
                  (c_end_kind_r == END_EEP ? vc_mask(current_vc) : '0);
            end else if (current_bcast) begin
              bc_valid = 1'b1;
            end else begin
              free_valid = 1'b1;
              free_rows = current_rows;
              drop_continuation = current_continuation;
            end
          end else begin
            crc16_error = !c_crc_good_r;
            if (current_store && current_written) begin
              op = '0;
              op.rewind = 1'b1;
              op.frame_vc = current_vc;
              candidate[4] = op;
              candidate_valid[4] = 1'b1;
            end
            hold_valid = 1'b0;
            raise_new  = 1'b1;
          end
          state = FRAME_IDLE;
        end else if (state == FRAME_DROP) begin
          state = FRAME_IDLE;
        end else if (!c_damaged_r) begin
          raise_enter = 1'b1;
        end
      end
    end
  end

  // A good frame numbered E overrides a recovery raised earlier in its row
  assign recovery_start = !accept && !i_link_reset &&
      (raise_new || (raise_enter && !recovering_r) || recovery_timeout);

  // Queue this cycle's operations in order
  always_comb begin
    push = '0;
    push_data = '0;
    for (int index = 0; index < CANDIDATES; index++) begin
      if (candidate_valid[index]) begin
        if (!push[0]) begin
          push[0] = 1'b1;
          push_data[0] = candidate[index];
        end else begin
          push[1] = 1'b1;
          push_data[1] = candidate[index];
        end
      end
    end
  end

  ldg_link_rx_queue #(
      .WIDTH(OP_BITS),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_link_reset),
      .i_push(push),
      .i_push_data(push_data),
      .o_valid(queue_valid),
      .o_data(queue_data),
      .o_fill(queue_fill)
  );

  assign queue_op = op_t'(queue_data);

  // Packets left open in the buffer by the commits it has been given
  always_comb begin
    buffer_open = buffer_open_r;
    for (int vc = 0; vc < VCS; vc++) begin
      if (queue_valid && queue_op.write && queue_op.commit && queue_op.wr_vc == vc_t'(vc)) begin
        buffer_open[vc] = !queue_op.last;
      end
      if (i_emptied[vc]) begin
        buffer_open[vc] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buffer_open_r <= '0;
    end else begin
      buffer_open_r <= buffer_open;
    end
  end
  assign o_wr_valid = queue_valid && queue_op.write;
  assign o_wr_vc = queue_op.wr_vc;
  assign o_wr_data = queue_op.data;
  assign o_wr_last = queue_op.last;
  assign o_wr_bytes = queue_op.bytes;
  assign o_wr_error = queue_op.error;
  assign o_commit = queue_valid && queue_op.commit;
  assign o_rewind = queue_valid && queue_op.rewind;
  assign o_frame_vc = queue_op.frame_vc;

  // Frame and packet state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= FRAME_IDLE;
      expected_r <= '0;
      recovering_r <= 1'b0;
      recovery_r <= '0;
      current_vc_r <= '0;
      current_bcast_r <= 1'b0;
      current_store_r <= 1'b0;
      current_continuation_r <= 1'b0;
      current_words_r <= '0;
      current_rows_r <= '0;
      current_partial_r <= 1'b0;
      current_written_r <= 1'b0;
      open_r <= '0;
      discard_r <= '0;
      reset_pending_r <= '0;
      reset_rewind_r <= '0;
      hold_valid_r <= 1'b0;
      hold_final_r <= 1'b0;
      hold_vc_r <= '0;
      hold_count_r <= '0;
      hold_last_r <= 1'b0;
      hold_error_r <= 1'b0;
      hold_bytes_r <= '0;
    end else begin
      state_r <= state;
      expected_r <= expected;
      current_vc_r <= current_vc;
      current_bcast_r <= current_bcast;
      current_store_r <= current_store;
      current_continuation_r <= current_continuation;
      current_words_r <= current_words;
      current_rows_r <= current_rows;
      current_partial_r <= current_partial;
      current_written_r <= current_written;
      open_r <= open;
      discard_r <= discard;
      reset_pending_r <= reset_pending;
      reset_rewind_r <= reset_rewind;
      hold_valid_r <= hold_valid;
      hold_final_r <= hold_final;
      hold_vc_r <= hold_vc;
      hold_count_r <= hold_count;
      hold_last_r <= hold_last;
      hold_error_r <= hold_error;
      hold_bytes_r <= hold_bytes;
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
    hold_data_r <= hold_data;
    bc_words_r  <= bc_words;
  end

  // Side outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_free_valid <= 1'b0;
      o_free_vc <= '0;
      o_free_rows <= '0;
      o_bc_valid <= 1'b0;
      o_bc_channel <= '0;
      o_bc_data <= '0;
      o_crc8_error <= 1'b0;
      o_crc16_error <= 1'b0;
      o_drop_continuation <= 1'b0;
      o_drop_rx_reset <= 1'b0;
    end else begin
      o_free_valid <= free_valid;
      o_free_vc <= current_vc;
      o_free_rows <= free_rows;
      o_bc_valid <= bc_valid;
      if (bc_valid) begin
        o_bc_channel <= bc_words[0][BCAST_CHANNEL_BITS-1:0];
        o_bc_data <= {bc_words[2], bc_words[1]};
      end
      o_crc8_error <= crc8_error;
      o_crc16_error <= crc16_error;
      o_drop_continuation <= drop_continuation;
      o_drop_rx_reset <= drop_rx_reset;
    end
  end

  ldg_link_rx_request #(
      .VCS(VCS)
  ) u_request (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_link_reset(i_link_reset),
      .i_link_up(i_link_up),
      .i_ack_gap(i_ack_gap),
      .i_nack_repeat(i_nack_repeat),
      .i_recovery_timeout(i_recovery_timeout),
      .i_fct_refresh(i_fct_refresh),
      .i_frame_rows(i_frame_rows),
      .i_expected(expected_r),
      .i_ack_due(ack_due && !i_link_reset),
      .i_recovering(recovering_r),
      .i_recovery_start(recovery_start),
      .i_recovery(recovery_r),
      .i_storing(state_r == FRAME_STORE),
      .o_recovery_timeout(recovery_timeout),
      .o_ack_request(o_ack_request),
      .o_ack_seq(o_ack_seq),
      .i_ack_taken(i_ack_taken),
      .o_nack_request(o_nack_request),
      .o_nack_seq(o_nack_seq),
      .o_nack_recovery(o_nack_recovery),
      .i_nack_taken(i_nack_taken),
      .o_fct_request(o_fct_request),
      .o_fct_vc(o_fct_vc),
      .o_fct_limit(o_fct_limit),
      .i_fct_taken(i_fct_taken),
      .i_credit_limit(i_credit_limit)
  );

`ifndef SYNTHESIS
  // Row shape from the multi-lane layer, where the count field can hold more than LANES
  if ((1 << COUNT_BITS) > LANES + 1) begin : g_count_check
    a_row_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_row_valid |-> 32'(i_row_count) <= LANES)
    else $error("row with %0d payload words", i_row_count);
  end

  // No frame is written while the link reset ends open packets
  a_reset_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (reset_pending_r != '0 || reset_rewind_r != '0) |-> !c_valid_r)
  else $error("row received while the link reset is in progress");

  // At most two operations a cycle
  a_two_operations :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(candidate_valid) <= 2)
  else $error("%0d receive buffer operations in one cycle", $countones(candidate_valid));

  // Commits and rewinds never meet in one operation
  a_commit_or_rewind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_commit && o_rewind))
  else $error("commit and rewind together");

  // Stored rows are full except a packet's last
  a_full_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid && !o_wr_last |-> o_wr_bytes == ROW_BYTES_BITS'(LANES * BYTES_PER_WORD))
  else $error("short row written inside a packet");
`endif

endmodule
