// Multi-lane receiver

module ldg_mlane_rx
  import ldg_pkg::*;
#(
    parameter int LANES = 4,
    parameter int VCS   = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Lanes
    input logic [LANES-1:0] i_lane_valid,
    input logic [LANES-1:0][WORD_BITS-1:0] i_lane_word,
    input logic [LANES-1:0][BYTES_PER_WORD-1:0] i_lane_k,
    input logic [LANES-1:0] i_lane_damaged,

    // Deskew and lane map
    input logic [LANES-1:0] i_rx_set,
    output logic [LANES-1:0] o_deskewed,
    output logic [LANES-1:0] o_rx_map,
    output logic o_align_seen,
    output logic [3:0] o_align_tag,
    output logic [LANES-1:0] o_deskew_error,

    // Frame rows
    output logic o_row_valid,
    output logic o_row_sof_valid,
    output logic [WORD_BITS-1:0] o_row_sof,
    output logic [$clog2(LANES+1)-1:0] o_row_count,
    output logic [LANES-1:0][WORD_BITS-1:0] o_row_data,
    output logic o_row_end_valid,
    output logic [WORD_BITS-1:0] o_row_end,
    output logic o_row_damaged,

    // Link control
    output ack_t o_ack,
    output nack_t o_nack,
    output fct_t [VCS-1:0] o_fct,
    output logic o_lset_valid,
    output logic [LSET_WORDS-1:0][WORD_BITS-1:0] o_lset_words,
    output logic [3:0] o_crc8_errors
);

  localparam int TIME_BITS = 7;
  localparam int COUNT_BITS = $clog2(LANES + 1);

  // Frame word kinds
  localparam logic [1:0] KIND_DATA = 2'd0;
  localparam logic [1:0] KIND_SOF = 2'd1;
  localparam logic [1:0] KIND_END = 2'd2;

  // LSET assembly
  typedef enum logic [1:0] {
    LSET_WAIT_HEADER   = 2'd0,
    LSET_WAIT_ROLES    = 2'd1,
    LSET_WAIT_DIRS     = 2'd2,
    LSET_WAIT_INTERVAL = 2'd3
  } lset_state_e;

  logic [TIME_BITS-1:0] now_r;

  // Deskew FIFO heads
  logic [LANES-1:0] flush;
  logic [LANES-1:0] pop;
  logic [LANES-1:0] skip;
  logic [LANES-1:0] head_valid;
  logic [LANES-1:0] head_mark;
  word_t [LANES-1:0] head_word;
  logic [LANES-1:0] head_control;
  logic [LANES-1:0] head_damaged;
  logic [LANES-1:0] mark_pending;
  logic [LANES-1:0][TIME_BITS-1:0] mark_age;
  logic [LANES-1:0] mark_good;
  logic [LANES-1:0][LANES-1:0] mark_map;
  logic [LANES-1:0][3:0] mark_tag;
  logic [LANES-1:0] mark_switching;
  logic [LANES-1:0] overflow;

  // Release control
  logic [LANES-1:0] live;
  logic [LANES-1:0] release_error;
  logic [LANES-1:0] deskew_error;
  logic [LANES-1:0] deskew_held_r;
  logic [LANES-1:0] present;
  logic row_read;
  logic [LANES-1:0] row_map;

  // Lane row after deskew
  logic row_valid_r;
  logic [LANES-1:0] row_present_r;
  logic [LANES-1:0] row_map_r;
  word_t [LANES-1:0] row_word_r;
  logic [LANES-1:0] row_control_r;
  logic [LANES-1:0] row_damaged_r;

  // Word classes
  logic [LANES-1:0] slot_damaged;
  logic [LANES-1:0] frame_word;
  logic [LANES-1:0][1:0] frame_kind;
  logic [LANES-1:0] crc_good;
  logic [LANES-1:0] checked;
  logic [LANES-1:0] crc_bad;
  logic [LANES-1:0] is_ack;
  logic [LANES-1:0] is_nack;
  logic [LANES-1:0] is_fct;
  logic [LANES-1:0] is_lset_header;
  logic [LANES-1:0] is_lset_roles;
  logic [LANES-1:0] is_lset_dirs;
  logic [LANES-1:0] is_lset_interval;
  logic [LANES-1:0] lset_scope;

  // Frame words packed for the row former
  logic [LANES-1:0][COUNT_BITS-1:0] frame_rank;
  logic [COUNT_BITS-1:0] push_count;
  logic [LANES-1:0][1:0] push_kind;
  logic [LANES-1:0] push_damaged;
  logic [LANES-1:0][WORD_BITS-1:0] push_words;
  logic [COUNT_BITS-1:0] packed_count;
  logic [LANES-1:0][1:0] packed_kind;
  logic [LANES-1:0] packed_damaged;
  logic [LANES-1:0][WORD_BITS-1:0] packed_words;

  // Decoded control
  ack_t ack_nxt;
  nack_t nack_nxt;
  fct_t [VCS-1:0] fct_nxt;
  logic [3:0] crc8_errors_nxt;
  ack_t ack_r;
  nack_t nack_r;
  fct_t [VCS-1:0] fct_r;
  logic [3:0] crc8_errors_r;
  logic row_header;
  logic row_roles;
  logic row_dirs;
  logic row_interval;
  logic row_suspect;
  word_t header_word;
  word_t roles_word;
  word_t dirs_word;
  word_t interval_word;
  lset_state_e lset_state_r;
  word_t [LSET_WORDS-1:0] lset_words_r;
  logic lset_valid_r;

  // Time stamps for marks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + TIME_BITS'(1);
    end
  end

  assign live  = i_rx_set & i_lane_valid;
  assign flush = ~live | overflow;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    ldg_mlane_deskew_lane #(
        .LANES(LANES),
        .TIME_BITS(TIME_BITS)
    ) u_deskew (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_flush(flush[lane]),
        .i_now(now_r),
        .i_valid(i_lane_valid[lane]),
        .i_word(i_lane_word[lane]),
        .i_k(i_lane_k[lane]),
        .i_damaged(i_lane_damaged[lane]),
        .i_pop(pop[lane]),
        .i_skip(skip[lane]),
        .o_head_valid(head_valid[lane]),
        .o_head_mark(head_mark[lane]),
        .o_head_word(head_word[lane]),
        .o_head_control(head_control[lane]),
        .o_head_damaged(head_damaged[lane]),
        .o_mark_pending(mark_pending[lane]),
        .o_mark_age(mark_age[lane]),
        .o_mark_good(mark_good[lane]),
        .o_mark_map(mark_map[lane]),
        .o_mark_tag(mark_tag[lane]),
        .o_mark_switching(mark_switching[lane]),
        .o_overflow(overflow[lane])
    );
  end

  ldg_mlane_release #(
      .LANES(LANES),
      .TIME_BITS(TIME_BITS)
  ) u_release (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_live(live),
      .i_overflow(overflow),
      .i_head_valid(head_valid),
      .i_head_mark(head_mark),
      .i_head_damaged(head_damaged),
      .i_mark_pending(mark_pending),
      .i_mark_age(mark_age),
      .i_mark_good(mark_good),
      .i_mark_map(mark_map),
      .i_mark_tag(mark_tag),
      .i_mark_switching(mark_switching),
      .o_pop(pop),
      .o_skip(skip),
      .o_present(present),
      .o_row_read(row_read),
      .o_row_map(row_map),
      .o_deskewed(o_deskewed),
      .o_rx_map(o_rx_map),
      .o_align_seen(o_align_seen),
      .o_align_tag(o_align_tag),
      .o_deskew_error(release_error)
  );

  // Count a deskew error in a cycle without a lane error of its lane
  // RX_ERROR counts cycles with a lane error, so a deskew error that met one of
  // the lane's damaged words would be lost. It waits for the next clean cycle.
  assign deskew_error = release_error | deskew_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      deskew_held_r <= '0;
    end else begin
      deskew_held_r <= deskew_error & i_lane_damaged;
    end
  end

  // Lane row register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_valid_r   <= 1'b0;
      row_present_r <= '0;
    end else begin
      row_valid_r   <= row_read;
      row_present_r <= present;
    end
  end

  // Capture the row every cycle, so the release decision drives no data enable
  always_ff @(posedge i_clk) begin
    row_map_r     <= row_map;
    row_word_r    <= head_word;
    row_control_r <= head_control;
    row_damaged_r <= head_damaged;
  end

  // Classify the words of the lane row
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic control;
      logic [7:0] code;
      logic known;
      control = row_control_r[lane];
      code = row_word_r[lane][7:0];
      known = control && (code inside {CODE_IDLE_INIT, CODE_SOF, CODE_END, CODE_ACK, CODE_NACK,
          CODE_FCT, CODE_LSET, CODE_LSET_ROLES, CODE_LSET_DIRS, CODE_LSET_INTERVAL});

      // A map lane that gave no word leaves a damaged slot
      slot_damaged[lane] = row_valid_r && row_map_r[lane] &&
          (!row_present_r[lane] || row_damaged_r[lane] || !(!control || known));

      checked[lane] = row_valid_r && row_present_r[lane] && !row_damaged_r[lane] && control &&
          (code inside {CODE_ACK, CODE_NACK, CODE_FCT, CODE_LSET, CODE_LSET_ROLES, CODE_LSET_DIRS,
          CODE_LSET_INTERVAL});
      lset_scope[lane] = row_valid_r && row_present_r[lane] &&
          (code inside {CODE_LSET, CODE_LSET_ROLES, CODE_LSET_DIRS, CODE_LSET_INTERVAL});
      crc_good[lane] = crc8_ok(row_word_r[lane]);

      // Link control from map lanes, LSET and NACK from every lane of the set
      // A far end whose link is down sends its NACK on its hot spares as well.
      crc_bad[lane] = checked[lane] && !crc_good[lane] &&
          (row_map_r[lane] || lset_scope[lane] || (code == CODE_NACK));
      is_ack[lane] = checked[lane] && crc_good[lane] && row_map_r[lane] && (code == CODE_ACK);
      is_nack[lane] = checked[lane] && crc_good[lane] && (code == CODE_NACK);
      is_fct[lane] = checked[lane] && crc_good[lane] && row_map_r[lane] && (code == CODE_FCT);
      is_lset_header[lane] = checked[lane] && crc_good[lane] && (code == CODE_LSET);
      is_lset_roles[lane] = checked[lane] && crc_good[lane] && (code == CODE_LSET_ROLES);
      is_lset_dirs[lane] = checked[lane] && crc_good[lane] && (code == CODE_LSET_DIRS);
      is_lset_interval[lane] = checked[lane] && crc_good[lane] && (code == CODE_LSET_INTERVAL);

      frame_word[lane] = slot_damaged[lane] || (row_valid_r && row_map_r[lane] &&
          (!control || ((code == CODE_SOF) || (code == CODE_END))));
      if (slot_damaged[lane] || !control) begin
        frame_kind[lane] = KIND_DATA;
      end else if (code == CODE_SOF) begin
        frame_kind[lane] = KIND_SOF;
      end else begin
        frame_kind[lane] = KIND_END;
      end
    end
  end

  // Count the frame words below each lane
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      frame_rank[lane] = '0;
      for (int lower = 0; lower < lane; lower++) begin
        frame_rank[lane] = frame_rank[lane] + COUNT_BITS'(frame_word[lower]);
      end
    end
    push_count = frame_rank[LANES-1] + COUNT_BITS'(frame_word[LANES-1]);
  end

  // Pack frame words in lane order, slot j from the lane of rank j
  always_comb begin
    push_kind    = '0;
    push_damaged = '0;
    push_words   = '0;
    for (int slot = 0; slot < LANES; slot++) begin
      for (int lane = slot; lane < LANES; lane++) begin
        if (frame_word[lane] && (frame_rank[lane] == COUNT_BITS'(slot))) begin
          push_kind[slot]    = push_kind[slot] | frame_kind[lane];
          push_damaged[slot] = push_damaged[slot] | slot_damaged[lane];
          push_words[slot]   = push_words[slot] | row_word_r[lane];
        end
      end
    end
  end

  // Register the packed words above four lanes, so wide packing and the row former's bank
  // rotator fall in separate cycles. The register adds a cycle to the frame path, so smaller
  // builds go without it.
  if (LANES > 4) begin : g_pack_stage
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        packed_count <= '0;
      end else begin
        packed_count <= push_count;
      end
    end

    always_ff @(posedge i_clk) begin
      packed_kind    <= push_kind;
      packed_damaged <= push_damaged;
      packed_words   <= push_words;
    end
  end else begin : g_pack_direct
    assign packed_count   = push_count;
    assign packed_kind    = push_kind;
    assign packed_damaged = push_damaged;
    assign packed_words   = push_words;
  end

  ldg_mlane_row_former #(
      .LANES(LANES)
  ) u_row_former (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_count(packed_count),
      .i_push_kind(packed_kind),
      .i_push_damaged(packed_damaged),
      .i_push_words(packed_words),
      .o_row_valid(o_row_valid),
      .o_row_sof_valid(o_row_sof_valid),
      .o_row_sof(o_row_sof),
      .o_row_count(o_row_count),
      .o_row_data(o_row_data),
      .o_row_end_valid(o_row_end_valid),
      .o_row_end(o_row_end),
      .o_row_damaged(o_row_damaged)
  );

  // Decode control words, highest slot wins
  always_comb begin
    int errors;
    ack_nxt = '0;
    nack_nxt = '0;
    fct_nxt = '0;
    row_header = 1'b0;
    row_roles = 1'b0;
    row_dirs = 1'b0;
    row_interval = 1'b0;
    header_word = '0;
    roles_word = '0;
    dirs_word = '0;
    interval_word = '0;
    errors = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (is_ack[lane]) begin
        ack_nxt.valid = 1'b1;
        ack_nxt.seq   = row_word_r[lane][8+:SEQ_BITS];
      end
      if (is_nack[lane]) begin
        nack_nxt.valid = 1'b1;
        nack_nxt.seq = row_word_r[lane][8+:SEQ_BITS];
        nack_nxt.recovery = row_word_r[lane][16+:RECOVERY_BITS];
      end
      for (int vc = 0; vc < VCS; vc++) begin
        if (is_fct[lane] && (32'(row_word_r[lane][14:12]) == vc)) begin
          fct_nxt[vc].valid = 1'b1;
          fct_nxt[vc].limit = {row_word_r[lane][11:8], row_word_r[lane][23:16]};
        end
      end
      if (is_lset_header[lane]) begin
        row_header  = 1'b1;
        header_word = row_word_r[lane];
      end
      if (is_lset_roles[lane]) begin
        row_roles  = 1'b1;
        roles_word = row_word_r[lane];
      end
      if (is_lset_dirs[lane]) begin
        row_dirs  = 1'b1;
        dirs_word = row_word_r[lane];
      end
      if (is_lset_interval[lane]) begin
        row_interval  = 1'b1;
        interval_word = row_word_r[lane];
      end
      errors = errors + int'(crc_bad[lane]);
    end
    crc8_errors_nxt = 4'(errors);
    row_suspect = |(crc_bad & lset_scope) || |(slot_damaged);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_r         <= '0;
      nack_r        <= '0;
      fct_r         <= '0;
      crc8_errors_r <= '0;
    end else begin
      ack_r         <= ack_nxt;
      nack_r        <= nack_nxt;
      fct_r         <= fct_nxt;
      crc8_errors_r <= crc8_errors_nxt;
    end
  end

  // Assemble header, roles, directions and interval from consecutive LSET rows
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lset_state_r <= LSET_WAIT_HEADER;
      lset_valid_r <= 1'b0;
      lset_words_r <= '0;
    end else begin
      lset_valid_r <= 1'b0;
      if (row_header) begin
        lset_state_r    <= LSET_WAIT_ROLES;
        lset_words_r[0] <= header_word;
      end else if (row_roles && (lset_state_r == LSET_WAIT_ROLES)) begin
        lset_state_r    <= LSET_WAIT_DIRS;
        lset_words_r[1] <= roles_word;
      end else if (row_dirs && (lset_state_r == LSET_WAIT_DIRS)) begin
        lset_state_r    <= LSET_WAIT_INTERVAL;
        lset_words_r[2] <= dirs_word;
      end else if (row_interval && (lset_state_r == LSET_WAIT_INTERVAL)) begin
        lset_state_r    <= LSET_WAIT_HEADER;
        lset_words_r[3] <= interval_word;
        lset_valid_r    <= 1'b1;
      end else if (row_roles || row_dirs || row_interval || row_suspect) begin
        lset_state_r <= LSET_WAIT_HEADER;
      end
    end
  end

  assign o_deskew_error = deskew_error & ~i_lane_damaged;
  assign o_ack          = ack_r;
  assign o_nack         = nack_r;
  assign o_fct          = fct_r;
  assign o_lset_valid   = lset_valid_r;
  assign o_lset_words   = lset_words_r;
  assign o_crc8_errors  = crc8_errors_r;

`ifndef SYNTHESIS
  // Assertions
  a_deskewed_in_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_deskewed & ~i_rx_set) == '0 ||
      $changed(
      i_rx_set
  ));

  a_lset_one_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lset_valid |=> !o_lset_valid);
`endif

endmodule
