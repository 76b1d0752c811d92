// Retry receiver buffer operations

module ldg_link_rx_store
  import ldg_pkg::*;
#(
    parameter int LANES = 4,
    parameter int VCS   = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_reset,

    // Checked rows
    input vc_t                               i_sof_vc,
    input logic                              i_sof_first,
    input logic                              i_sof_bcast,
    input logic      [$clog2(LANES + 1)-1:0] i_count,
    input word_t     [            LANES-1:0] i_data,
    input end_kind_e                         i_end_kind,
    input logic      [                  1:0] i_end_last_bytes_m1,

    // Frame events from the sequence unit
    output logic o_resetting,
    output logic o_start_blocked,
    input  logic i_storing,
    input  logic i_cut,
    input  logic i_start,
    input  logic i_row,
    input  logic i_drop,
    input  logic i_accept,
    input  logic i_bcast,

    // Receive VC buffer
    output logic                              o_wr_valid,
    output vc_t                               o_wr_vc,
    output word_t [                LANES-1:0] o_wr_data,
    output logic                              o_wr_last,
    output logic  [$clog2(LANES * 4 + 1)-1:0] o_wr_bytes,
    output logic                              o_wr_error,
    output logic                              o_commit,
    output logic                              o_rewind,
    output vc_t                               o_frame_vc,
    output logic                              o_free_valid,
    output vc_t                               o_free_vc,
    output logic  [                      5:0] o_free_rows,
    input  logic  [                  VCS-1:0] i_emptied,

    // Statistics
    output logic o_drop_continuation,
    output logic o_drop_rx_reset
);

  localparam int COUNT_BITS = $clog2(LANES + 1);
  localparam int ROW_BYTES_BITS = $clog2(LANES * BYTES_PER_WORD + 1);
  localparam int QUEUE_DEPTH = 4;
  localparam int FILL_BITS = $clog2(QUEUE_DEPTH + 1);
  localparam int CANDIDATES = 5;
  localparam int STALE_BITS = 7;
  localparam int BACKLOG_BITS = 4;
  localparam logic [5:0] FREE_MAX = 6'h3F;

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
    logic epoch;
    logic first;
    logic [5:0] rows;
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

  // An error end row made here, which no frame of the far end paid for
  function automatic logic own_end(logic write, logic last, logic [ROW_BYTES_BITS-1:0] bytes);
    return write && last && (bytes == '0);
  endfunction

  // Frame and packet state
  vc_t current_vc_r;
  vc_t current_vc;
  logic current_store_r;
  logic current_store;
  logic current_first_r;
  logic current_first;
  logic current_continuation_r;
  logic current_continuation;
  logic current_cut_first_r;
  logic current_cut_first;
  logic [5:0] current_rows_r;
  logic [5:0] current_rows;
  logic current_written_r;
  logic current_written;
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
  logic hold_first_r;
  logic hold_first;
  logic [5:0] hold_rows_r;
  logic [5:0] hold_rows;

  // Operations queued before each emptying of a VC
  logic [VCS-1:0] epoch_r;
  logic [VCS-1:0][STALE_BITS-1:0] stale_rows_r;
  logic [VCS-1:0][STALE_BITS-1:0] stale_rows;

  // Events of this cycle
  op_t [CANDIDATES-1:0] candidate;
  logic [CANDIDATES-1:0] candidate_valid;
  logic [1:0] push;
  op_t [1:0] push_op;
  logic [FILL_BITS-1:0] queue_fill;
  logic queue_valid;
  logic [OP_BITS-1:0] queue_data;
  op_t queue_op;
  logic queue_stale;
  logic queue_own_end;
  logic stale_frame;
  logic first_open;
  logic accept_continuation;
  logic accept_rx_reset;
  logic free_valid;
  logic [5:0] free_rows;
  logic stale_free_valid;
  vc_t stale_free_vc;
  logic [5:0] stale_free_rows;
  logic [1:0] rx_reset_events;
  logic [1:0] continuation_events;
  logic [BACKLOG_BITS-1:0] rx_reset_left_r;
  logic [BACKLOG_BITS-1:0] rx_reset_total;
  logic [BACKLOG_BITS-1:0] continuation_left_r;
  logic [BACKLOG_BITS-1:0] continuation_total;
  (* keep *) logic [BACKLOG_BITS-1:0] rx_reset_left_nxt;
  (* keep *) logic [BACKLOG_BITS-1:0] continuation_left_nxt;

  // A first frame on a VC with an open packet needs a queue entry for the error end
  // Its row is the one that the open packet's first frame paid for. The buffer writes one row
  // a cycle, so a run of such frames can outpace it. A frame that finds the queue without room
  // is refused and comes again in the replay.
  assign first_open = !i_sof_bcast && i_sof_first && vc_bit(open_r & ~i_emptied, i_sof_vc);
  assign o_start_blocked = first_open && queue_fill > FILL_BITS'(QUEUE_DEPTH - 3);
  assign o_resetting = (reset_pending_r != '0) || (reset_rewind_r != '0);

  // Turn frame events into buffer operations
  always_comb begin
    op_t op;

    op = '0;
    current_vc = current_vc_r;
    current_store = current_store_r;
    current_first = current_first_r;
    current_continuation = current_continuation_r;
    current_cut_first = current_cut_first_r;
    current_rows = current_rows_r;
    current_written = current_written_r;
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
    hold_first = hold_first_r;
    hold_rows = hold_rows_r;
    candidate = '0;
    candidate_valid = '0;
    accept_continuation = 1'b0;
    accept_rx_reset = 1'b0;
    free_valid = 1'b0;
    free_rows = '0;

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
      op.first = hold_first_r;
      op.rows = hold_rows_r;
      candidate[0] = op;
      candidate_valid[0] = 1'b1;
      hold_valid = 1'b0;
      hold_final = 1'b0;
    end

    // Stop storing a VC emptied by a user-domain reset
    // Its operations already queued are dropped as they leave the queue. A frame cut here
    // counts when it is accepted, as a continuation or as a first frame whose packet is lost.
    for (int vc = 0; vc < VCS; vc++) begin
      if (i_emptied[vc]) begin
        if (i_storing && current_store && current_vc == vc_t'(vc)) begin
          hold_valid = 1'b0;
          current_store = 1'b0;
          current_written = 1'b0;
          current_continuation = !current_first;
          current_cut_first = current_first;
          discard[vc] = 1'b1;
        end
        if (open[vc]) begin
          discard[vc] = 1'b1;
        end
        open[vc] = 1'b0;
        reset_rewind[vc] = 1'b0;
        reset_pending[vc] = 1'b0;
      end
    end

    // Link reset: drop every write not yet made, rewind every VC, then end the open packets
    // The buffer re-bases its credit on the committed rows in the reset cycle, so a frame
    // still waiting in the queue is dropped rather than committed afterwards. The error end of
    // an open packet takes the row that its first frame paid for.
    if (i_link_reset) begin
      candidate_valid = '0;
      hold_valid = 1'b0;
      hold_final = 1'b0;
      reset_rewind = ~i_emptied;
      reset_pending = buffer_open;
      open = '0;
      discard = '0;
    end else if (reset_rewind != '0) begin
      for (int vc = VCS - 1; vc >= 0; vc--) begin
        if (reset_rewind[vc]) begin
          op = '0;
          op.rewind = 1'b1;
          op.frame_vc = vc_t'(vc);
          candidate[2] = op;
        end
      end
      candidate_valid[2] = 1'b1;
      reset_rewind = reset_rewind & (reset_rewind - VCS'(1));
    end else if (reset_pending != '0 && queue_fill <= FILL_BITS'(QUEUE_DEPTH - 2)) begin
      for (int vc = VCS - 1; vc >= 0; vc--) begin
        if (reset_pending[vc]) begin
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
      reset_pending = reset_pending & ~vc_mask(candidate[2].frame_vc);
    end

    // Rewind the stored part of a frame cut by a SOF
    if (i_cut) begin
      if (current_store && current_written) begin
        op = '0;
        op.rewind = 1'b1;
        op.frame_vc = current_vc;
        candidate[1] = op;
        candidate_valid[1] = 1'b1;
      end
      hold_valid = 1'b0;
    end

    // Start a frame, ending a packet that a first frame finds open
    if (i_start) begin
      current_vc = i_sof_vc;
      current_store = !i_sof_bcast &&
          (i_sof_first || (vc_bit(open, i_sof_vc) && !vc_bit(discard, i_sof_vc)));
      current_first = i_sof_first;
      current_continuation = !i_sof_bcast && !i_sof_first &&
          (!vc_bit(open, i_sof_vc) || vc_bit(discard, i_sof_vc));
      current_cut_first = 1'b0;
      current_rows = '0;
      current_written = 1'b0;
      if (first_open) begin
        op = '0;
        op.write = 1'b1;
        op.wr_vc = i_sof_vc;
        op.last = 1'b1;
        op.error = 1'b1;
        op.commit = 1'b1;
        op.frame_vc = i_sof_vc;
        candidate[2] = op;
        candidate_valid[2] = 1'b1;
        open = open & ~vc_mask(i_sof_vc);
      end
    end

    // Write the held row and hold the new one
    if (i_row) begin
      if (current_store) begin
        if (hold_valid) begin
          op = '0;
          op.write = 1'b1;
          op.wr_vc = hold_vc;
          op.data = hold_data;
          op.bytes = ROW_BYTES_BITS'(LANES * BYTES_PER_WORD);
          op.frame_vc = hold_vc;
          candidate[3] = op;
          candidate_valid[3] = 1'b1;
          current_written = 1'b1;
        end
        hold_valid = 1'b1;
        hold_vc = current_vc;
        hold_data = i_data;
        hold_count = i_count;
      end
      current_rows = current_rows + 6'd1;
    end

    // Rewind a frame dropped by damage, length or its END
    if (i_drop) begin
      if (current_store && current_written) begin
        op = '0;
        op.rewind = 1'b1;
        op.frame_vc = current_vc;
        candidate[4] = op;
        candidate_valid[4] = 1'b1;
      end
      hold_valid = 1'b0;
    end

    // Commit an accepted frame with its last row, or free the rows of one not stored
    // A first frame not stored frees the row it paid for its packet's error end as well.
    if (i_accept) begin
      if (current_store) begin
        hold_final = 1'b1;
        hold_last = i_end_kind != END_EOF;
        hold_error = i_end_kind == END_EEP;
        hold_bytes = (i_end_kind == END_EOF) ? ROW_BYTES_BITS'(LANES * BYTES_PER_WORD) :
            ROW_BYTES_BITS'({hold_count, 2'b00}) - ROW_BYTES_BITS'(3) +
            ROW_BYTES_BITS'(i_end_last_bytes_m1);
        hold_first = current_first;
        hold_rows = current_rows;
        open = (open & ~vc_mask(current_vc)) | (i_end_kind == END_EOF ? vc_mask(current_vc) : '0);
        discard = (discard & ~vc_mask(current_vc)) |
            (i_end_kind == END_EEP ? vc_mask(current_vc) : '0);
      end else if (!i_bcast) begin
        free_valid = 1'b1;
        free_rows = current_rows + 6'(current_cut_first);
        accept_continuation = current_continuation;
        accept_rx_reset = current_cut_first;
      end
    end
  end

  // Queue this cycle's operations in order, each marked with its VC's emptying count
  always_comb begin
    op_t op;
    op = '0;
    push = '0;
    push_op = '0;
    for (int index = 0; index < CANDIDATES; index++) begin
      if (candidate_valid[index]) begin
        op = candidate[index];
        op.epoch = vc_bit(epoch_r, op.frame_vc);
        if (!push[0]) begin
          push[0] = 1'b1;
          push_op[0] = op;
        end else begin
          push[1] = 1'b1;
          push_op[1] = op;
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
      .i_push_data(push_op),
      .o_valid(queue_valid),
      .o_data(queue_data),
      .o_fill(queue_fill)
  );

  assign queue_op = op_t'(queue_data);

  // Drop an operation queued before its VC was emptied
  // A frame accepted before the emptying and not yet committed is not stored. Its rows are
  // freed and it counts as a continuation, or as a first frame whose packet is lost. An error
  // end made here counts nothing then, because the emptying counts its packet.
  assign queue_stale = queue_valid && (queue_op.epoch != vc_bit(epoch_r, queue_op.frame_vc));
  assign queue_own_end = own_end(queue_op.write, queue_op.last, queue_op.bytes);
  assign stale_frame = queue_stale && queue_op.commit && !queue_own_end;

  assign o_wr_valid = queue_valid && !queue_stale && queue_op.write;
  assign o_wr_vc = queue_op.wr_vc;
  assign o_wr_data = queue_op.data;
  assign o_wr_last = queue_op.last;
  assign o_wr_bytes = queue_op.bytes;
  assign o_wr_error = queue_op.error;
  assign o_commit = queue_valid && !queue_stale && queue_op.commit;
  assign o_rewind = queue_valid && !queue_stale && queue_op.rewind;
  assign o_frame_vc = queue_op.frame_vc;

  // Packets left open in the buffer by the commits it has been given
  always_comb begin
    buffer_open = buffer_open_r;
    for (int vc = 0; vc < VCS; vc++) begin
      if (o_wr_valid && o_commit && queue_op.wr_vc == vc_t'(vc)) begin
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
      epoch_r <= '0;
    end else begin
      buffer_open_r <= buffer_open;
      epoch_r <= epoch_r ^ i_emptied;
    end
  end

  // Free the rows of dropped frames
  // A frame accepted and not stored goes first, and the rows of dropped queued frames wait
  // for a cycle without one, lowest VC first.
  always_comb begin
    stale_free_valid = 1'b0;
    stale_free_vc = '0;
    stale_free_rows = '0;
    for (int vc = VCS - 1; vc >= 0; vc--) begin
      if (stale_rows_r[vc] != '0) begin
        stale_free_valid = 1'b1;
        stale_free_vc = vc_t'(vc);
        stale_free_rows = (stale_rows_r[vc] > STALE_BITS'(FREE_MAX)) ? FREE_MAX :
            stale_rows_r[vc][5:0];
      end
    end
  end

  always_comb begin
    stale_rows = stale_rows_r;
    if (!free_valid && stale_free_valid) begin
      for (int vc = 0; vc < VCS; vc++) begin
        if (stale_free_vc == vc_t'(vc)) begin
          stale_rows[vc] = stale_rows[vc] - STALE_BITS'(stale_free_rows);
        end
      end
    end
    if (stale_frame) begin
      for (int vc = 0; vc < VCS; vc++) begin
        if (queue_op.wr_vc == vc_t'(vc)) begin
          stale_rows[vc] = stale_rows[vc] + STALE_BITS'(queue_op.rows) +
              STALE_BITS'(queue_op.first);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      stale_rows_r <= '0;
    end else begin
      stale_rows_r <= stale_rows;
    end
  end

  // Count lost packets and continuation frames, up to two a cycle, one a cycle out
  assign rx_reset_events = 2'(accept_rx_reset) + 2'(stale_frame && queue_op.first) +
      2'(queue_valid && !queue_stale && queue_op.commit && queue_own_end);
  assign continuation_events = 2'(accept_continuation) + 2'(stale_frame && !queue_op.first);
  assign rx_reset_total = rx_reset_left_r + BACKLOG_BITS'(rx_reset_events);
  assign continuation_total = continuation_left_r + BACKLOG_BITS'(continuation_events);

  // Keep the next counts as nets, so that the synchronous reset stays a gate of its own
  // Merged into the count logic by synthesis, the reset cleared the count only through terms
  // that cancel, and the netlist simulated from unknown values never left X.
  assign rx_reset_left_nxt = rx_reset_total - BACKLOG_BITS'(rx_reset_total != '0);
  assign continuation_left_nxt = continuation_total - BACKLOG_BITS'(continuation_total != '0);

  // Frame and packet state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      current_vc_r <= '0;
      current_store_r <= 1'b0;
      current_first_r <= 1'b0;
      current_continuation_r <= 1'b0;
      current_cut_first_r <= 1'b0;
      current_rows_r <= '0;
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
      hold_first_r <= 1'b0;
      hold_rows_r <= '0;
    end else begin
      current_vc_r <= current_vc;
      current_store_r <= current_store;
      current_first_r <= current_first;
      current_continuation_r <= current_continuation;
      current_cut_first_r <= current_cut_first;
      current_rows_r <= current_rows;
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
      hold_first_r <= hold_first;
      hold_rows_r <= hold_rows;
    end
  end

  always_ff @(posedge i_clk) begin
    hold_data_r <= hold_data;
  end

  // Side outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_free_valid <= 1'b0;
      o_free_vc <= '0;
      o_free_rows <= '0;
      rx_reset_left_r <= '0;
      continuation_left_r <= '0;
      o_drop_continuation <= 1'b0;
      o_drop_rx_reset <= 1'b0;
    end else begin
      o_free_valid <= free_valid || (stale_free_valid && !i_link_reset);
      o_free_vc <= free_valid ? current_vc : stale_free_vc;
      o_free_rows <= free_valid ? free_rows : stale_free_rows;
      rx_reset_left_r <= rx_reset_left_nxt;
      continuation_left_r <= continuation_left_nxt;
      o_drop_rx_reset <= rx_reset_total != '0;
      o_drop_continuation <= continuation_total != '0;
    end
  end

`ifndef SYNTHESIS
  // At most two operations a cycle
  a_two_operations :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(candidate_valid) <= 2)
  else $error("%0d receive buffer operations in one cycle", $countones(candidate_valid));

  // Commits and rewinds never meet in one operation
  a_commit_or_rewind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_commit && o_rewind))
  else $error("commit and rewind together");

  // Only the error ends made here are rows with no bytes
  // The receive buffer tells them from the far end's ends by that alone.
  a_far_end_bytes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hold_final_r && hold_last_r |-> hold_bytes_r != '0)
  else $error("far end's packet end stored with no bytes");

  // Stored rows are full except a packet's last
  a_full_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid && !o_wr_last |-> o_wr_bytes == ROW_BYTES_BITS'(LANES * BYTES_PER_WORD))
  else $error("short row written inside a packet");

  // Count the operations of each VC in the queue and those left from before its emptying
  logic [VCS-1:0][FILL_BITS-1:0] queued_r;
  logic [VCS-1:0][FILL_BITS-1:0] stale_left_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      queued_r <= '0;
      stale_left_r <= '0;
    end else begin
      for (int vc = 0; vc < VCS; vc++) begin
        logic [FILL_BITS-1:0] count;
        logic popped;
        popped = queue_valid && queue_op.frame_vc == vc_t'(vc);
        count  = queued_r[vc] - FILL_BITS'(popped);
        for (int index = 0; index < 2; index++) begin
          count = count + FILL_BITS'(push[index] && push_op[index].frame_vc == vc_t'(vc));
        end
        queued_r[vc] <= count;
        if (i_emptied[vc]) begin
          stale_left_r[vc] <= count;
        end else if (popped && queue_stale) begin
          stale_left_r[vc] <= stale_left_r[vc] - 1'b1;
        end
      end
    end
  end

  for (genvar vc = 0; vc < VCS; vc++) begin : g_check
    // One bit of emptying count tells the operations apart, because a VC is emptied again
    // only after the last operation from before its previous emptying has left the queue
    a_one_emptying_queued :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_emptied[vc] |-> stale_left_r[vc] == '0)
    else $error("VC %0d emptied again with operations from before its last emptying queued", vc);

    // The buffer zeroes a VC only between the operations it has been given
    a_emptied_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_emptied[vc] |-> !(queue_valid && !queue_stale && queue_op.frame_vc == vc_t'(vc)))
    else $error("VC %0d emptied while one of its operations reaches the buffer", vc);

    // Rows of dropped frames never pass what the queue and the held row can carry
    a_stale_rows_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(stale_rows_r[vc]) <= 2 * (QUEUE_DEPTH + 1))
    else $error("VC %0d has %0d rows of dropped frames to free", vc, stale_rows_r[vc]);
  end

  // The counts waiting to go out stay within their counters
  a_backlog_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(rx_reset_left_r) + 2 < (1 << BACKLOG_BITS) &&
      32'(continuation_left_r) + 2 < (1 << BACKLOG_BITS))
  else $error("drop counts backed up: %0d and %0d", rx_reset_left_r, continuation_left_r);

  // An error end is made only with room for it in the queue
  a_own_end_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start && first_open |-> queue_fill <= FILL_BITS'(QUEUE_DEPTH - 3))
  else $error("error end made on VC %0d with the write queue full", i_sof_vc);
`endif

endmodule
