// Deskew FIFO of one receiving lane

module ldg_mlane_deskew_lane
  import ldg_pkg::*;
#(
    parameter int LANES = 4,
    parameter int TIME_BITS = 7
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic [TIME_BITS-1:0] i_now,

    // Words from the lane layer
    input logic i_valid,
    input word_t i_word,
    input kflags_t i_k,
    input logic i_damaged,

    // Head of the FIFO
    input logic i_pop,
    input logic i_skip,
    output logic o_head_valid,
    output logic o_head_mark,
    output word_t o_head_word,
    output logic o_head_control,
    output logic o_head_damaged,

    // Oldest mark not yet read
    output logic o_mark_pending,
    output logic [TIME_BITS-1:0] o_mark_age,
    output logic o_mark_good,
    output logic [LANES-1:0] o_mark_map,
    output logic [3:0] o_mark_tag,
    output logic o_mark_switching,

    output logic o_overflow
);

  localparam int DEPTH = 32;
  localparam int PTR_BITS = $clog2(DEPTH);
  localparam int MARK_DEPTH = 4;
  localparam int MARK_PTR_BITS = $clog2(MARK_DEPTH);

  typedef struct packed {
    logic mark;
    logic damaged;
    logic control;
    word_t word;
  } entry_t;

  typedef struct packed {
    logic [PTR_BITS:0] position;
    logic good;
    logic [LANES-1:0] map;
    logic [3:0] tag;
    logic switching;
  } mark_t;

  entry_t memory[DEPTH];
  mark_t marks[MARK_DEPTH];
  logic [PTR_BITS:0] wr_ptr_r;
  logic [PTR_BITS:0] rd_ptr_r;
  logic [PTR_BITS:0] count;
  logic [MARK_PTR_BITS-1:0] mark_wr_ptr_r;
  logic [MARK_PTR_BITS-1:0] mark_rd_ptr_r;
  logic [MARK_PTR_BITS:0] mark_count_r;

  // ALIGN run on the write side
  logic in_run_r;
  logic run_good_r;
  logic [LANES-1:0] run_map_r;
  logic [3:0] run_tag_r;
  logic run_switching_r;

  logic is_align;
  logic align_good;
  logic write;
  logic write_mark;
  logic fifo_full;
  logic marks_full;
  logic pop_mark;
  logic [MARK_PTR_BITS-1:0] mark_rd_ptr_nxt;
  logic [MARK_PTR_BITS:0] marks_left;
  logic [TIME_BITS-1:0] mark_times[MARK_DEPTH];
  logic [TIME_BITS-1:0] mark_age_r;
  entry_t head;
  mark_t mark_head;
  mark_t mark_new;
  entry_t entry_new;
  logic overflow_r;

  // Classify the incoming word
  // The lane layer passes K28.1 only in the words that it takes as ALIGN words, damaged
  // ones included. None is written, because writing one would shift this lane against the
  // others.
  assign is_align = i_k[0] && (i_word[7:0] == CODE_ALIGN);
  assign align_good = is_align && !i_damaged && (i_k == K_CONTROL) && crc8_ok(i_word);

  assign count = wr_ptr_r - rd_ptr_r;
  assign fifo_full = count == (PTR_BITS + 1)'(DEPTH);
  assign marks_full = mark_count_r == (MARK_PTR_BITS + 1)'(MARK_DEPTH);
  assign write_mark = in_run_r && !is_align;
  assign write = i_valid && !i_flush && !is_align && !fifo_full && !(write_mark && marks_full);

  // Store K flags as a control bit, and any other flag pattern as damage
  assign entry_new.mark = write_mark;
  assign entry_new.damaged = i_damaged || !((i_k == K_DATA) || (i_k == K_CONTROL));
  assign entry_new.control = i_k == K_CONTROL;
  assign entry_new.word = i_word;

  assign mark_new.position = wr_ptr_r;
  assign mark_new.good = run_good_r;
  assign mark_new.map = run_map_r;
  assign mark_new.tag = run_tag_r;
  assign mark_new.switching = run_switching_r;

  assign head = memory[rd_ptr_r[PTR_BITS-1:0]];
  assign mark_head = marks[mark_rd_ptr_r];
  assign pop_mark = i_pop && head.mark;

  // Track the ALIGN run and its latest good word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      in_run_r        <= 1'b0;
      run_good_r      <= 1'b0;
      run_map_r       <= '0;
      run_tag_r       <= '0;
      run_switching_r <= 1'b0;
    end else if (i_valid) begin
      in_run_r <= is_align;
      if (is_align && !in_run_r) begin
        run_good_r <= align_good;
      end else if (align_good) begin
        run_good_r <= 1'b1;
      end
      if (align_good) begin
        run_map_r <= i_word[8+:LANES];
        run_tag_r <= i_word[19:16];
        run_switching_r <= i_word[ALIGN_SWITCH_BIT];
      end
    end
  end

  // Storage
  always_ff @(posedge i_clk) begin
    if (write) begin
      memory[wr_ptr_r[PTR_BITS-1:0]] <= entry_new;
    end
    if (write && write_mark) begin
      marks[mark_wr_ptr_r] <= mark_new;
      mark_times[mark_wr_ptr_r] <= i_now;
    end
  end

  // Pointers
  // A skip drops every word ahead of the oldest mark, or every word when no mark is stored.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wr_ptr_r      <= '0;
      rd_ptr_r      <= '0;
      mark_wr_ptr_r <= '0;
      mark_rd_ptr_r <= '0;
      mark_count_r  <= '0;
    end else begin
      if (write) begin
        wr_ptr_r <= wr_ptr_r + (PTR_BITS + 1)'(1);
      end
      if (i_skip) begin
        rd_ptr_r <= (mark_count_r != '0) ? mark_head.position : wr_ptr_r;
      end else if (i_pop) begin
        rd_ptr_r <= rd_ptr_r + (PTR_BITS + 1)'(1);
      end
      if (write && write_mark) begin
        mark_wr_ptr_r <= mark_wr_ptr_r + MARK_PTR_BITS'(1);
      end
      if (pop_mark) begin
        mark_rd_ptr_r <= mark_rd_ptr_r + MARK_PTR_BITS'(1);
      end
      mark_count_r <= mark_count_r + (MARK_PTR_BITS + 1)'(write && write_mark) -
          (MARK_PTR_BITS + 1)'(pop_mark);
    end
  end

  // Age the next oldest mark a cycle ahead, so the release logic starts from a flop
  assign mark_rd_ptr_nxt = mark_rd_ptr_r + MARK_PTR_BITS'(pop_mark);
  assign marks_left = mark_count_r - (MARK_PTR_BITS + 1)'(pop_mark);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      mark_age_r <= '0;
    end else if (marks_left == '0) begin
      mark_age_r <= TIME_BITS'(1);
    end else begin
      mark_age_r <= TIME_BITS'(i_now + TIME_BITS'(1) - mark_times[mark_rd_ptr_nxt]);
    end
  end

  // Report a word lost to a full FIFO
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      overflow_r <= 1'b0;
    end else begin
      overflow_r <= i_valid && !is_align && (fifo_full || (write_mark && marks_full));
    end
  end

  assign o_head_valid   = count != '0;
  assign o_head_mark    = head.mark;
  assign o_head_word    = head.word;
  assign o_head_control = head.control;
  assign o_head_damaged = head.damaged;
  assign o_mark_pending = mark_count_r != '0;
  assign o_mark_age     = mark_age_r;
  assign o_mark_good    = mark_head.good;
  assign o_mark_map     = mark_head.map;
  assign o_mark_tag     = mark_head.tag;
  assign o_mark_switching = mark_head.switching;
  assign o_overflow     = overflow_r;

`ifndef SYNTHESIS
  // Assertions
  a_pop_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush) i_pop |-> o_head_valid);

  a_mark_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_head_valid && o_head_mark |-> o_mark_pending);

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count <= (PTR_BITS + 1)'(DEPTH));

  a_skip_unmarked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_skip |-> !i_pop && !(o_head_valid && o_head_mark));
`endif

endmodule
