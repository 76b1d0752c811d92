// Retry layer transmitter return stage and retry buffer writes

module ldg_link_tx_return
  import ldg_pkg::*;
  import ldg_link_tx_pkg::*;
#(
    parameter int LANES = 4,
    parameter int VCS   = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_reset,
    input seq_t i_next,
    input logic i_trigger,

    // Rows from the issue stage
    input issue_t  i_p2,
    input bc_msg_t i_p2_msg,

    // Transmit VC buffer read data
    input logic                              i_txb_rd_valid,
    input word_t [                LANES-1:0] i_txb_rd_data,
    input logic                              i_txb_rd_last,
    input logic  [$clog2(LANES * 4 + 1)-1:0] i_txb_rd_bytes,
    input logic                              i_txb_rd_user_error,
    input logic                              i_txb_rd_fail,
    input logic                              i_txb_rd_held_end,

    // Retry buffer
    output logic                       o_rtb_wr_en,
    output logic       [SLOT_BITS-1:0] o_rtb_wr_slot,
    output logic       [          5:0] o_rtb_wr_row,
    output word_t      [    LANES-1:0] o_rtb_wr_data,
    input  logic                       i_rtb_rd_valid,
    input  word_t      [    LANES-1:0] i_rtb_rd_data,
    input  logic                       i_rtb_rd_fail,
    input  logic       [SLOT_BITS-1:0] i_replay_slot,
    output slot_info_t                 o_replay_info,

    // Credit refund
    output logic       o_refund_valid,
    output vc_t        o_refund_vc,
    output logic [5:0] o_refund_rows,

    // Frames reported to the scheduler
    output logic       o_sent_valid,
    output logic       o_sent_bcast,
    output vc_t        o_sent_vc,
    output logic [6:0] o_sent_words,

    // Rows to the output stage
    output logic                              o_row_valid,
    output logic                              o_row_first,
    output logic                              o_row_end,
    output word_t                             o_row_sof,
    output word_t     [            LANES-1:0] o_row_data,
    output logic      [$clog2(LANES + 1)-1:0] o_row_words,
    output end_kind_e                         o_row_end_kind,
    output logic      [                  1:0] o_row_last_bytes_m1,

    // Return stage state
    output issue_t                      o_s3,
    output logic                        o_s3_keep,
    output logic                        o_s3_frame_end,
    output logic                        o_number,
    output logic                        o_fail_event,
    output logic      [  SLOT_BITS-1:0] o_s3_slot,
    output logic                        o_s3_bcast,
    output end_kind_e                   o_s3_end_kind,
    output logic                        o_s3_fail,
    output logic                        o_s3_held_end,
    output logic      [        VCS-1:0] o_fail_active,
    output logic      [        VCS-1:0] o_fail_epoch,
    output vc_t       [RETRY_SLOTS-1:0] o_slot_vc
);

  localparam int WORD_COUNT_BITS = $clog2(LANES + 1);
  localparam int ROW_BYTES_BITS = $clog2(LANES * BYTES_PER_WORD + 1);
  localparam int BCAST_ROWS = (BCAST_FRAME_WORDS + LANES - 1) / LANES;
  localparam int BCAST_LAST_WORDS = BCAST_FRAME_WORDS - (BCAST_ROWS - 1) * LANES;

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

  issue_t p2_r;
  word_t [LANES-1:0] p2_data;
  logic [WORD_COUNT_BITS-1:0] p2_words;
  logic [1:0] p2_last_bytes_m1;
  logic p2_fail;
  // The replay fields of the last stage are used at this stage only
  /* verilator lint_off UNUSEDSIGNAL */
  issue_t s3_r;
  /* verilator lint_on UNUSEDSIGNAL */
  word_t [LANES-1:0] s3_data_r;
  logic [WORD_COUNT_BITS-1:0] s3_words_r;
  logic [1:0] s3_last_bytes_m1_r;
  logic s3_fail_r;
  logic s3_user_error_r;
  logic s3_held_end_r;
  logic s3_discard;
  logic s3_keep;
  logic s3_new;
  logic s3_frame_end;
  logic s3_first_of_packet;
  logic s3_bcast;
  vc_t s3_sof_vc;
  seq_t s3_seq;
  end_kind_e s3_end_kind;
  word_t s3_sof;
  logic [6:0] s3_frame_words;
  logic number;
  logic fail_event;
  seq_t current_seq_r;
  logic [6:0] frame_words_r;
  logic replay_fail_r;
  logic open_fail_r;
  end_kind_e s3_packet_kind;
  logic [VCS-1:0] mid_packet_r;
  logic [VCS-1:0] fail_active_r;
  logic [VCS-1:0] fail_epoch_r;
  slot_info_t slot_info_r[RETRY_SLOTS];
  logic refund_valid;
  logic [5:0] refund_rows;
  logic sent_valid_r;
  logic sent_bcast_r;
  vc_t sent_vc_r;
  logic [6:0] sent_words_r;

  assign p2_r = i_p2;

  // Select and mask the returning row
  always_comb begin
    logic [ROW_BYTES_BITS-1:0] bytes;
    p2_data = '0;
    p2_words = WORD_COUNT_BITS'(LANES);
    p2_last_bytes_m1 = 2'd3;
    p2_fail = 1'b0;
    bytes = i_txb_rd_bytes;
    unique case (p2_r.source)
      SOURCE_TXB: begin
        p2_fail = i_txb_rd_fail;
        if (!i_txb_rd_fail) begin
          p2_words = WORD_COUNT_BITS'((ROW_BYTES_BITS + 2)'(bytes) + (ROW_BYTES_BITS + 2)'(3) >> 2);
          p2_last_bytes_m1 = 2'(bytes - ROW_BYTES_BITS'(1));
        end
        for (int byte_index = 0; byte_index < LANES * BYTES_PER_WORD; byte_index++) begin
          if (i_txb_rd_fail || (ROW_BYTES_BITS'(byte_index) < bytes)) begin
            p2_data[byte_index/BYTES_PER_WORD][8*(byte_index%BYTES_PER_WORD)+:8] =
                i_txb_rd_data[byte_index/BYTES_PER_WORD][8*(byte_index%BYTES_PER_WORD)+:8];
          end
        end
      end
      SOURCE_RTB: begin
        p2_fail = i_rtb_rd_fail;
        p2_data = i_rtb_rd_data;
        p2_last_bytes_m1 = p2_r.last_bytes_m1;
        if (p2_r.end_row) begin
          p2_words = WORD_COUNT_BITS'(p2_r.last_words);
        end
      end
      default: begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (int'(p2_r.row) * LANES + lane == 0) begin
            p2_data[lane] = word_t'(i_p2_msg.channel);
          end else if (int'(p2_r.row) * LANES + lane == 1) begin
            p2_data[lane] = i_p2_msg.data[31:0];
          end else if (int'(p2_r.row) * LANES + lane == 2) begin
            p2_data[lane] = i_p2_msg.data[63:32];
          end
        end
        if (p2_r.end_row) begin
          p2_words = WORD_COUNT_BITS'(BCAST_LAST_WORDS);
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      s3_r <= '0;
    end else begin
      s3_r <= p2_r;
      s3_r.send <= p2_r.send && !i_trigger;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p2_r.valid) begin
      s3_data_r <= p2_data;
      s3_words_r <= p2_words;
      s3_last_bytes_m1_r <= p2_last_bytes_m1;
      s3_fail_r <= p2_fail;
      s3_user_error_r <= i_txb_rd_user_error;
      s3_held_end_r <= i_txb_rd_held_end;
    end
  end

  // Drop rows of the VC issued after a failed row and before the issue stage saw it
  assign s3_discard = (s3_r.source == SOURCE_TXB) && vc_bit(
      fail_active_r, s3_r.vc
  ) && (s3_r.epoch == vc_bit(
      fail_epoch_r, s3_r.vc
  ));
  assign s3_keep = s3_r.valid && !s3_discard;
  assign s3_new = s3_r.source != SOURCE_RTB;
  assign number = s3_keep && s3_new && (s3_r.row == '0);

  // Transmit buffer failure seen at the return stage
  assign fail_event = s3_keep && (s3_r.source == SOURCE_TXB) && s3_fail_r;

  // Build the frame header and end
  always_comb begin
    s3_frame_end = s3_r.end_row;
    s3_seq = s3_r.seq;
    s3_bcast = s3_r.bcast;
    s3_first_of_packet = s3_r.first;
    s3_sof_vc = s3_r.vc;
    s3_end_kind = s3_r.end_kind;
    unique case (s3_r.source)
      SOURCE_TXB: begin
        s3_frame_end = s3_r.end_row || s3_fail_r;
        s3_seq = (s3_r.row == '0) ? i_next : current_seq_r;
        s3_bcast = 1'b0;
        s3_first_of_packet = !vc_bit(mid_packet_r, s3_r.vc);
        if (s3_fail_r || (s3_r.last_ahead && s3_user_error_r)) begin
          s3_end_kind = END_EEP;
        end else if (s3_r.last_ahead) begin
          s3_end_kind = END_EOP;
        end else begin
          s3_end_kind = END_EOF;
        end
      end
      SOURCE_BCAST: begin
        s3_seq = (s3_r.row == '0) ? i_next : current_seq_r;
        s3_bcast = 1'b1;
        s3_first_of_packet = 1'b1;
        s3_sof_vc = '0;
        s3_end_kind = END_EOP;
      end
      default: begin
        if (s3_fail_r || (replay_fail_r && s3_r.row != '0)) begin
          s3_end_kind = END_EEP;
        end
      end
    endcase
    // End a frame as EEP when a replayed row of it failed before it went on from the buffer
    s3_packet_kind = s3_end_kind;
    if (s3_new && open_fail_r && s3_r.row != '0) begin
      s3_end_kind = END_EEP;
    end
    s3_sof = make_sof(s3_bcast, s3_first_of_packet, s3_sof_vc, s3_seq);
    s3_frame_words = (s3_r.row == '0 ? 7'd0 : frame_words_r) + 7'(s3_words_r);
  end

  // Write new rows into the retry buffer
  assign o_rtb_wr_en   = s3_keep && s3_new;
  assign o_rtb_wr_slot = s3_seq[SLOT_BITS-1:0];
  assign o_rtb_wr_row  = s3_r.row;
  assign o_rtb_wr_data = s3_data_r;

  // Give back reserved credit the frame did not use
  // The row reserved for an error end is kept only by a frame with the first bit.
  always_comb begin
    refund_valid = 1'b0;
    refund_rows  = '0;
    if (s3_r.valid && s3_r.source == SOURCE_TXB) begin
      if (s3_discard && s3_r.row == '0) begin
        refund_valid = 1'b1;
        refund_rows  = s3_r.reserved;
      end else if (s3_keep && s3_frame_end) begin
        refund_valid = 1'b1;
        refund_rows  = s3_r.reserved - (s3_r.row + 6'd1) - 6'(s3_first_of_packet);
      end
    end
  end

  // Frame bookkeeping at the return stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      current_seq_r <= '0;
      frame_words_r <= '0;
      replay_fail_r <= 1'b0;
      open_fail_r <= 1'b0;
      mid_packet_r <= '0;
      fail_active_r <= '0;
      fail_epoch_r <= '0;
      sent_valid_r <= 1'b0;
      sent_bcast_r <= 1'b0;
      sent_vc_r <= '0;
      sent_words_r <= '0;
      for (int slot = 0; slot < RETRY_SLOTS; slot++) begin
        slot_info_r[slot] <= '0;
      end
    end else begin
      sent_valid_r <= 1'b0;
      // Rows of a new frame written in the background interleave with replayed rows
      if (s3_keep && s3_new) begin
        current_seq_r <= s3_seq;
        frame_words_r <= s3_frame_words;
      end
      if (s3_keep && !s3_new) begin
        replay_fail_r <= (replay_fail_r && s3_r.row != '0) || s3_fail_r;
      end
      if (s3_keep && s3_new && s3_r.row == '0) begin
        open_fail_r <= 1'b0;
      end else if (s3_keep && !s3_new && s3_fail_r && s3_r.seq == current_seq_r) begin
        open_fail_r <= 1'b1;
      end

      // Report a frame dropped before its first row as ended, so that the scheduler
      // releases the frame it holds for it
      if (s3_r.valid && s3_r.source == SOURCE_TXB && s3_discard && s3_r.row == '0) begin
        sent_valid_r <= 1'b1;
        sent_bcast_r <= 1'b0;
        sent_vc_r <= s3_r.vc;
        sent_words_r <= '0;
      end

      // Record the slot header and end of a new frame
      if (s3_keep && s3_new) begin
        if (s3_r.row == '0) begin
          slot_info_r[s3_seq[SLOT_BITS-1:0]].vc <= s3_sof_vc;
          slot_info_r[s3_seq[SLOT_BITS-1:0]].bcast <= s3_bcast;
          slot_info_r[s3_seq[SLOT_BITS-1:0]].first <= s3_first_of_packet;
        end
        if (s3_frame_end) begin
          slot_info_r[s3_seq[SLOT_BITS-1:0]].rows <= s3_r.row + 6'd1;
          slot_info_r[s3_seq[SLOT_BITS-1:0]].last_words <= TX_WORD_COUNT_BITS'(s3_words_r);
          slot_info_r[s3_seq[SLOT_BITS-1:0]].end_kind <= s3_end_kind;
          slot_info_r[s3_seq[SLOT_BITS-1:0]].last_bytes_m1 <= s3_last_bytes_m1_r;
          sent_valid_r <= 1'b1;
          sent_bcast_r <= s3_bcast;
          sent_vc_r <= s3_sof_vc;
          sent_words_r <= s3_frame_words;
          for (int vc = 0; vc < VCS; vc++) begin
            if (!s3_bcast && s3_r.vc == vc_t'(vc)) begin
              mid_packet_r[vc] <= s3_packet_kind == END_EOF;
            end
          end
        end
      end

      // Track a failed row until rows issued after it have passed
      for (int vc = 0; vc < VCS; vc++) begin
        if (s3_r.vc == vc_t'(vc)) begin
          if (fail_event) begin
            fail_active_r[vc] <= 1'b1;
            fail_epoch_r[vc]  <= s3_r.epoch;
          end else if (s3_r.valid && s3_r.source == SOURCE_TXB && !s3_discard) begin
            fail_active_r[vc] <= 1'b0;
          end
        end
      end
    end
  end

  // Frame header of the slot being replayed
  assign o_replay_info = slot_info_r[i_replay_slot];

  for (genvar slot = 0; slot < RETRY_SLOTS; slot++) begin : g_slot_vc
    assign o_slot_vc[slot] = slot_info_r[slot].vc;
  end

  assign o_refund_valid = refund_valid;
  assign o_refund_vc = s3_r.vc;
  assign o_refund_rows = refund_rows;

  assign o_sent_valid = sent_valid_r;
  assign o_sent_bcast = sent_bcast_r;
  assign o_sent_vc = sent_vc_r;
  assign o_sent_words = sent_words_r;

  assign o_row_valid = s3_keep && s3_r.send && !i_trigger;
  assign o_row_first = s3_r.row == '0;
  assign o_row_end = s3_frame_end;
  assign o_row_sof = s3_sof;
  assign o_row_data = s3_data_r;
  assign o_row_words = s3_words_r;
  assign o_row_end_kind = s3_end_kind;
  assign o_row_last_bytes_m1 = s3_last_bytes_m1_r;

  assign o_s3 = s3_r;
  assign o_s3_keep = s3_keep;
  assign o_s3_frame_end = s3_frame_end;
  assign o_number = number;
  assign o_fail_event = fail_event;
  assign o_s3_slot = s3_seq[SLOT_BITS-1:0];
  assign o_s3_bcast = s3_bcast;
  assign o_s3_end_kind = s3_packet_kind;
  assign o_s3_fail = s3_fail_r;
  assign o_s3_held_end = s3_held_end_r;
  assign o_fail_active = fail_active_r;
  assign o_fail_epoch = fail_epoch_r;

`ifndef SYNTHESIS
  // Read data returns exactly two cycles after the read
  a_txb_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      (p2_r.valid && p2_r.source == SOURCE_TXB) == i_txb_rd_valid)
  else $error("transmit buffer row out of step with its read");

  a_rtb_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      (p2_r.valid && p2_r.source == SOURCE_RTB) == i_rtb_rd_valid)
  else $error("retry buffer row out of step with its read");

  // Row byte count in range
  a_txb_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      i_txb_rd_valid && !i_txb_rd_fail |->
      i_txb_rd_bytes != '0 && i_txb_rd_bytes <= ROW_BYTES_BITS'(LANES * BYTES_PER_WORD))
  else $error("transmit buffer row with %0d bytes", i_txb_rd_bytes);

  // Only the last row of a packet is short
  a_txb_full_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      i_txb_rd_valid && !i_txb_rd_last && !i_txb_rd_fail |->
      i_txb_rd_bytes == ROW_BYTES_BITS'(LANES * BYTES_PER_WORD))
  else $error("short transmit buffer row inside a packet");
`endif

endmodule
