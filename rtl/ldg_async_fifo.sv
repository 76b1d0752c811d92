// Asynchronous FIFO

// Each side has its own reset. A reset never clears a pointer by itself. The
// two sides close, re-base both pointers to zero and open again through a
// handshake, so a reset of either side alone, or of both with any overlap,
// empties the FIFO. The write side requests with one level and the read side
// answers with its state, Gray-coded, so neither needs to see a pulse.

module ldg_async_fifo #(
    parameter int WIDTH = 72,
    parameter int DEPTH_LOG2 = 2
) (
    input  logic             i_wr_clk,
    input  logic             i_wr_rst_n,
    input  logic             i_wr_valid,
    output logic             o_wr_ready,
    input  logic [WIDTH-1:0] i_wr_data,
    input  logic             i_rd_clk,
    input  logic             i_rd_rst_n,
    output logic             o_rd_valid,
    input  logic             i_rd_ready,
    output logic [WIDTH-1:0] o_rd_data
);

  localparam int STAGES = 2;
  localparam int DEPTH = 2 ** DEPTH_LOG2;
  localparam int POINTER_BITS = DEPTH_LOG2 + 1;

  // The read side opens this long after it sees the request, so the re-based
  // write pointer has crossed
  localparam int SETTLE_CYCLES = STAGES + 2;
  localparam int SETTLE_BITS = $clog2(SETTLE_CYCLES + 1);

  typedef logic [POINTER_BITS-1:0] pointer_t;

  typedef enum logic [1:0] {
    WR_DOWN = 2'd0,
    WR_UP   = 2'd1,
    WR_OPEN = 2'd2
  } wr_state_e;

  // Read states step through a Gray cycle, as the write side samples them
  typedef enum logic [1:0] {
    RD_DOWN  = 2'b00,
    RD_READY = 2'b01,
    RD_OPEN  = 2'b11,
    RD_CLOSE = 2'b10
  } rd_state_e;

  logic     [      WIDTH-1:0] memory             [DEPTH];

  // Write side
  wr_state_e                  wr_state_r;
  wr_state_e                  wr_state_nxt;
  logic                       wr_req_r;
  logic     [            1:0] wr_rd_state_code;
  rd_state_e                  wr_rd_state;
  logic                       wr_rebase;
  pointer_t                   wr_binary_r;
  pointer_t                   wr_binary_nxt;
  pointer_t                   wr_gray_r;
  pointer_t                   wr_rd_gray;
  logic                       wr_full;
  logic                       wr_push;

  // Read side
  rd_state_e                  rd_state_r;
  rd_state_e                  rd_state_nxt;
  logic     [SETTLE_BITS-1:0] rd_settle_count_r;
  logic                       rd_settled;
  logic                       rd_req;
  logic                       rd_rebase;
  pointer_t                   rd_binary_r;
  pointer_t                   rd_binary_nxt;
  pointer_t                   rd_gray_r;
  pointer_t                   rd_wr_gray;
  logic                       rd_empty;
  logic                       rd_pop;

  // Write side

  // Synchronize the read state
  ldg_sync #(
      .WIDTH(2),
      .STAGES(STAGES),
      .RESET_VALUE(RD_DOWN)
  ) u_rd_state_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .i_data (rd_state_r),
      .o_data (wr_rd_state_code)
  );

  assign wr_rd_state = rd_state_e'(wr_rd_state_code);

  ldg_sync #(
      .WIDTH(POINTER_BITS),
      .STAGES(STAGES),
      .RESET_VALUE('0)
  ) u_rd_pointer_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .i_data (rd_gray_r),
      .o_data (wr_rd_gray)
  );

  // Step the write session
  // A read state seen for one cycle only, while a read reset moves it two
  // bits, at worst costs one more round of the handshake.
  always_comb begin
    wr_state_nxt = wr_state_r;
    case (wr_state_r)
      WR_DOWN: begin
        if (wr_rd_state == RD_READY) begin
          wr_state_nxt = WR_UP;
        end
      end
      WR_UP: begin
        if (wr_rd_state == RD_OPEN) begin
          wr_state_nxt = WR_OPEN;
        end else if (wr_rd_state != RD_READY) begin
          wr_state_nxt = WR_DOWN;
        end
      end
      WR_OPEN: begin
        if (wr_rd_state != RD_OPEN) begin
          wr_state_nxt = WR_DOWN;
        end
      end
      default: wr_state_nxt = WR_DOWN;
    endcase
  end

  // Raise the request a cycle after the re-base, so the pointer crosses first
  always_ff @(posedge i_wr_clk) begin
    if (!i_wr_rst_n) begin
      wr_state_r <= WR_DOWN;
      wr_req_r   <= 1'b0;
    end else begin
      wr_state_r <= wr_state_nxt;
      wr_req_r   <= (wr_state_r != WR_DOWN) && (wr_state_nxt != WR_DOWN);
    end
  end

  // Re-base on leaving DOWN, while the read side is seen re-based and closed
  assign wr_rebase = (wr_state_r == WR_DOWN) && (wr_rd_state == RD_READY);

  // Full when the pointers differ in the top two Gray bits only
  assign wr_full = (wr_gray_r == {~wr_rd_gray[POINTER_BITS-1-:2], wr_rd_gray[POINTER_BITS-3:0]});
  assign o_wr_ready = (wr_state_r == WR_OPEN) && i_wr_rst_n && !wr_full;
  assign wr_push = i_wr_valid && o_wr_ready;
  assign wr_binary_nxt = wr_binary_r + pointer_t'(wr_push);

  // Advance or re-base the write pointer
  always_ff @(posedge i_wr_clk) begin
    if (wr_rebase) begin
      wr_binary_r <= '0;
      wr_gray_r   <= '0;
    end else begin
      wr_binary_r <= wr_binary_nxt;
      wr_gray_r   <= wr_binary_nxt ^ (wr_binary_nxt >> 1);
    end
  end

  // Write the entry
  always_ff @(posedge i_wr_clk) begin
    if (wr_push) begin
      memory[wr_binary_r[DEPTH_LOG2-1:0]] <= i_wr_data;
    end
  end

  // Read side

  // Synchronize the request
  // Resets to "requesting", so that a low request seen before this side's
  // reset is not taken as the write side having closed since.
  ldg_sync #(
      .WIDTH(1),
      .STAGES(STAGES),
      .RESET_VALUE(1'b1)
  ) u_rd_handshake_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n),
      .i_data (wr_req_r),
      .o_data (rd_req)
  );

  ldg_sync #(
      .WIDTH(POINTER_BITS),
      .STAGES(STAGES),
      .RESET_VALUE('0)
  ) u_wr_pointer_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n),
      .i_data (wr_gray_r),
      .o_data (rd_wr_gray)
  );

  // Count settling cycles while the request is high
  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n) begin
      rd_settle_count_r <= '0;
    end else if (rd_state_r != RD_READY || !rd_req) begin
      rd_settle_count_r <= '0;
    end else if (!rd_settled) begin
      rd_settle_count_r <= rd_settle_count_r + 1'b1;
    end
  end

  assign rd_settled = (rd_settle_count_r == SETTLE_BITS'(SETTLE_CYCLES));

  // Step the read session
  always_comb begin
    rd_state_nxt = rd_state_r;
    case (rd_state_r)
      RD_DOWN: begin
        if (!rd_req) begin
          rd_state_nxt = RD_READY;
        end
      end
      RD_READY: begin
        if (rd_req && rd_settled) begin
          rd_state_nxt = RD_OPEN;
        end
      end
      RD_OPEN: begin
        if (!rd_req) begin
          rd_state_nxt = RD_CLOSE;
        end
      end
      default: rd_state_nxt = RD_DOWN;
    endcase
  end

  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n) begin
      rd_state_r <= RD_DOWN;
    end else begin
      rd_state_r <= rd_state_nxt;
    end
  end

  // Re-base on leaving DOWN, once the write side is seen closed
  assign rd_rebase = (rd_state_r == RD_DOWN) && !rd_req;

  assign rd_empty = (rd_gray_r == rd_wr_gray);
  assign o_rd_valid = (rd_state_r == RD_OPEN) && i_rd_rst_n && !rd_empty;
  assign o_rd_data = memory[rd_binary_r[DEPTH_LOG2-1:0]];
  assign rd_pop = o_rd_valid && i_rd_ready;
  assign rd_binary_nxt = rd_binary_r + pointer_t'(rd_pop);

  // Advance or re-base the read pointer
  always_ff @(posedge i_rd_clk) begin
    if (rd_rebase) begin
      rd_binary_r <= '0;
      rd_gray_r   <= '0;
    end else begin
      rd_binary_r <= rd_binary_nxt;
      rd_gray_r   <= rd_binary_nxt ^ (rd_binary_nxt >> 1);
    end
  end

  // Parameter checks
  if (DEPTH_LOG2 < 1) begin : g_depth_check
    $error("ldg_async_fifo needs DEPTH_LOG2 of at least 1");
  end

`ifndef SYNTHESIS
  // Write pointer moves one Gray bit at a time while the read side may look
  a_wr_gray_step :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n)
      $past(wr_state_r) == WR_OPEN |-> $countones(wr_gray_r ^ $past(wr_gray_r)) <= 1)
  else $error("write Gray pointer moved by more than one bit");

  // Read pointer moves one Gray bit at a time while the write side may look
  a_rd_gray_step :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n)
      $past(rd_state_r) == RD_OPEN |-> $countones(rd_gray_r ^ $past(rd_gray_r)) <= 1)
  else $error("read Gray pointer moved by more than one bit");

  // Pointers are re-based and equal when the read side opens
  a_rd_open_empty :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n)
      rd_state_r == RD_READY && rd_state_nxt == RD_OPEN |-> rd_gray_r == '0 && rd_wr_gray == '0)
  else $error("read side opened with pointers not re-based");

  // Presented entry holds until taken
  a_rd_hold :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n)
      o_rd_valid && !i_rd_ready |=> !i_rd_rst_n || (o_rd_valid && $stable(
      o_rd_data
  )) || rd_state_r != RD_OPEN)
  else $error("read entry changed before it was taken");

  // No transfer while in reset
  a_wr_reset_closed :
  assert property (@(posedge i_wr_clk) !i_wr_rst_n |-> !o_wr_ready)
  else $error("write side ready in reset");

  a_rd_reset_closed :
  assert property (@(posedge i_rd_clk) !i_rd_rst_n |-> !o_rd_valid)
  else $error("read side valid in reset");

  // Write side open only while requesting
  a_wr_open_requesting :
  assert property (@(posedge i_wr_clk) disable iff (!i_wr_rst_n)
      wr_state_r == WR_OPEN |-> wr_req_r)
  else $error("write side open without a request");

  // Read state moves one bit at a time outside reset
  a_rd_state_step :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n)
      $past(i_rd_rst_n) |-> $countones(rd_state_r ^ $past(rd_state_r)) <= 1)
  else $error("read state moved by more than one bit");

  // Tag each entry with the count of writes before it
  // The count is never reset, so tags keep their order across resets of either
  // side, and tags are compared only by their difference.
  logic [     31:0] write_count_r;
  logic [     31:0] entry_tag     [DEPTH];
  logic [WIDTH-1:0] entry_data    [DEPTH];
  logic [     31:0] read_tag;
  logic [     31:0] last_tag_r;
  logic             read_gap_r;

  always_ff @(posedge i_wr_clk) begin
    if (wr_push) begin
      entry_tag[wr_binary_r[DEPTH_LOG2-1:0]] <= write_count_r;
      entry_data[wr_binary_r[DEPTH_LOG2-1:0]] <= i_wr_data;
      write_count_r <= write_count_r + 32'd1;
    end
  end

  assign read_tag = entry_tag[rd_binary_r[DEPTH_LOG2-1:0]];

  // Track the last entry read, and whether a re-base came since
  // A read reset empties the FIFO, so anything read after it was written after
  // it, and the write count stands in for the last entry read.
  always_ff @(posedge i_rd_clk) begin
    if (!i_rd_rst_n) begin
      last_tag_r <= write_count_r - 32'd1;
      read_gap_r <= 1'b1;
    end else if (rd_pop) begin
      last_tag_r <= read_tag;
      read_gap_r <= 1'b0;
    end else if (rd_rebase) begin
      read_gap_r <= 1'b1;
    end
  end

  // An entry leaves with the data written with it
  a_rd_data :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n)
      o_rd_valid |-> o_rd_data == entry_data[rd_binary_r[DEPTH_LOG2-1:0]])
  else $error("entry %0d read with other data than written", read_tag);

  // Entries leave in order and none twice, across resets of either side
  a_rd_newer :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n)
      o_rd_valid |-> 32'(read_tag - last_tag_r - 32'd1) < 32'h8000_0000)
  else $error("entry %0d read after entry %0d", read_tag, last_tag_r);

  // None is lost unless a reset emptied the FIFO
  a_rd_next :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n)
      o_rd_valid && !read_gap_r |-> read_tag == last_tag_r + 32'd1)
  else $error("entry %0d read after entry %0d with no reset between", read_tag, last_tag_r);

  // An entry read was written, and at most DEPTH are held
  a_rd_held :
  assert property (@(posedge i_rd_clk) disable iff (!i_rd_rst_n)
      o_rd_valid |-> 32'(write_count_r - read_tag - 32'd1) < 32'(DEPTH))
  else $error("entry %0d read with %0d written", read_tag, write_count_r);
`endif

endmodule
