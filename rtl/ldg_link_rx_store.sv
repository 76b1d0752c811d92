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

  // Frame and packet state
  vc_t current_vc_r;
  vc_t current_vc;
  logic current_store_r;
  logic current_store;
  logic current_continuation_r;
  logic current_continuation;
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

  // Events of this cycle
  op_t [CANDIDATES-1:0] candidate;
  logic [CANDIDATES-1:0] candidate_valid;
  logic [1:0] push;
  logic [1:0][OP_BITS-1:0] push_data;
  logic [FILL_BITS-1:0] queue_fill;
  logic queue_valid;
  logic [OP_BITS-1:0] queue_data;
  op_t queue_op;
  logic first_open;
  logic drop_continuation;
  logic drop_rx_reset;
  logic free_valid;
  logic [5:0] free_rows;

  // A first frame on a VC with an open packet needs a queue entry for the error end
  assign first_open = !i_sof_bcast && i_sof_first && vc_bit(open_r & ~i_emptied, i_sof_vc);
  assign o_start_blocked = first_open && queue_fill > FILL_BITS'(QUEUE_DEPTH - 3);
  assign o_resetting = (reset_pending_r != '0) || (reset_rewind_r != '0);

  // Turn frame events into buffer operations
  always_comb begin
    op_t op;

    op = '0;
    current_vc = current_vc_r;
    current_store = current_store_r;
    current_continuation = current_continuation_r;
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
    candidate = '0;
    candidate_valid = '0;
    drop_continuation = 1'b0;
    drop_rx_reset = 1'b0;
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
        if (i_storing && current_store && current_vc == vc_t'(vc)) begin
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
      current_continuation = !i_sof_bcast && !i_sof_first &&
          (!vc_bit(open, i_sof_vc) || vc_bit(discard, i_sof_vc));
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
        drop_rx_reset = 1'b1;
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
    if (i_accept) begin
      if (current_store) begin
        hold_final = 1'b1;
        hold_last = i_end_kind != END_EOF;
        hold_error = i_end_kind == END_EEP;
        hold_bytes = (i_end_kind == END_EOF) ? ROW_BYTES_BITS'(LANES * BYTES_PER_WORD) :
            ROW_BYTES_BITS'({hold_count, 2'b00}) - ROW_BYTES_BITS'(3) +
            ROW_BYTES_BITS'(i_end_last_bytes_m1);
        open = (open & ~vc_mask(current_vc)) | (i_end_kind == END_EOF ? vc_mask(current_vc) : '0);
        discard = (discard & ~vc_mask(current_vc)) |
            (i_end_kind == END_EEP ? vc_mask(current_vc) : '0);
      end else if (!i_bcast) begin
        free_valid = 1'b1;
        free_rows = current_rows;
        drop_continuation = current_continuation;
      end
    end
  end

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
      current_vc_r <= '0;
      current_store_r <= 1'b0;
      current_continuation_r <= 1'b0;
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
    end else begin
      current_vc_r <= current_vc;
      current_store_r <= current_store;
      current_continuation_r <= current_continuation;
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
      o_drop_continuation <= 1'b0;
      o_drop_rx_reset <= 1'b0;
    end else begin
      o_free_valid <= free_valid;
      o_free_vc <= current_vc;
      o_free_rows <= free_rows;
      o_drop_continuation <= drop_continuation;
      o_drop_rx_reset <= drop_rx_reset;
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

  // Stored rows are full except a packet's last
  a_full_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_valid && !o_wr_last |-> o_wr_bytes == ROW_BYTES_BITS'(LANES * BYTES_PER_WORD))
  else $error("short row written inside a packet");
`endif

endmodule
