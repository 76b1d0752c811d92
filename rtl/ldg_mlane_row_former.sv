// Receive frame row former

module ldg_mlane_row_former
  import ldg_pkg::*;
#(
    parameter int LANES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Frame words of one lane row, packed in order
    input logic [$clog2(LANES+1)-1:0] i_push_count,
    input logic [LANES-1:0][1:0] i_push_kind,
    input logic [LANES-1:0] i_push_damaged,
    input logic [LANES-1:0][WORD_BITS-1:0] i_push_words,

    // Frame rows
    output logic o_row_valid,
    output logic o_row_sof_valid,
    output logic [WORD_BITS-1:0] o_row_sof,
    output logic [$clog2(LANES+1)-1:0] o_row_count,
    output logic [LANES-1:0][WORD_BITS-1:0] o_row_data,
    output logic o_row_end_valid,
    output logic [WORD_BITS-1:0] o_row_end,
    output logic o_row_damaged
);

  localparam int WINDOW = LANES + 2;
  localparam int DEPTH = (LANES <= 2) ? 32 : 64;
  localparam int COUNT_BITS = $clog2(DEPTH + 1);
  localparam int PUSH_BITS = $clog2(LANES + 1);
  localparam int POP_BITS = $clog2(WINDOW + 1);

  // Frame word kinds
  localparam logic [1:0] KIND_SOF = 2'd1;
  localparam logic [1:0] KIND_END = 2'd2;

  typedef struct packed {
    logic [1:0] kind;
    logic damaged;
    word_t word;
  } entry_t;

  localparam int ENTRY_BITS = $bits(entry_t);

  entry_t [LANES-1:0] push_entries;
  entry_t [WINDOW-1:0] window;
  logic [COUNT_BITS-1:0] fifo_count;
  logic [POP_BITS-1:0] pop_count;

  // Row being formed
  logic emit;
  logic sof_take;
  logic end_take;
  logic damaged;
  logic [PUSH_BITS-1:0] payload_count;
  logic [LANES-1:0][WORD_BITS-1:0] payload;
  logic [WORD_BITS-1:0] end_word;

  // Registered row
  logic row_valid_r;
  logic row_sof_valid_r;
  logic [WORD_BITS-1:0] row_sof_r;
  logic [PUSH_BITS-1:0] row_count_r;
  logic [LANES-1:0][WORD_BITS-1:0] row_data_r;
  logic row_end_valid_r;
  logic [WORD_BITS-1:0] row_end_r;
  logic row_damaged_r;

  // Pack entries
  always_comb begin
    for (int slot = 0; slot < LANES; slot++) begin
      push_entries[slot].kind = i_push_kind[slot];
      push_entries[slot].damaged = i_push_damaged[slot];
      push_entries[slot].word = i_push_words[slot];
    end
  end

  ldg_mlane_gearbox #(
      .WIDTH(ENTRY_BITS),
      .DEPTH(DEPTH),
      .IN_WORDS(LANES),
      .OUT_WORDS(WINDOW)
  ) u_gearbox (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_push_count(i_push_count),
      .i_push_words(push_entries),
      .i_pop_count(pop_count),
      .o_head_words(window),
      .o_count(fifo_count)
  );

  // Scan the window for one row
  always_comb begin
    logic stop;
    logic full;
    logic [POP_BITS-1:0] taken;
    emit = 1'b0;
    end_take = 1'b0;
    damaged = 1'b0;
    payload_count = '0;
    payload = '0;
    end_word = window[0].word;
    stop = 1'b0;
    full = 1'b0;
    sof_take = (fifo_count != '0) && (window[0].kind == KIND_SOF);
    taken = POP_BITS'(sof_take);

    for (int slot = 0; slot < WINDOW; slot++) begin
      if (!stop && (slot >= (sof_take ? 1 : 0))) begin
        if (32'(slot) >= 32'(fifo_count)) begin
          stop = 1'b1;
        end else if (full) begin
          stop = 1'b1;
          if (window[slot].kind == KIND_END) begin
            end_take = 1'b1;
            end_word = window[slot].word;
            taken = POP_BITS'(slot + 1);
          end
        end else if (window[slot].kind == KIND_SOF) begin
          stop = 1'b1;
          emit = 1'b1;
        end else if (window[slot].kind == KIND_END) begin
          stop = 1'b1;
          emit = 1'b1;
          end_take = 1'b1;
          end_word = window[slot].word;
          taken = POP_BITS'(slot + 1);
        end else begin
          payload[payload_count] = window[slot].word;
          payload_count = payload_count + PUSH_BITS'(1);
          damaged = damaged || window[slot].damaged;
          taken = POP_BITS'(slot + 1);
          if (32'(payload_count) == LANES) begin
            full = 1'b1;
            emit = 1'b1;
          end
        end
      end
    end

    pop_count = emit ? taken : '0;
  end

  // Row outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_valid_r     <= 1'b0;
      row_sof_valid_r <= 1'b0;
      row_end_valid_r <= 1'b0;
      row_damaged_r   <= 1'b0;
      row_count_r     <= '0;
    end else begin
      row_valid_r     <= emit;
      row_sof_valid_r <= emit && sof_take;
      row_end_valid_r <= emit && end_take;
      row_damaged_r   <= emit && damaged;
      row_count_r     <= emit ? payload_count : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      row_sof_r  <= window[0].word;
      row_data_r <= payload;
      row_end_r  <= end_word;
    end
  end

  assign o_row_valid     = row_valid_r;
  assign o_row_sof_valid = row_sof_valid_r;
  assign o_row_sof       = row_sof_r;
  assign o_row_count     = row_count_r;
  assign o_row_data      = row_data_r;
  assign o_row_end_valid = row_end_valid_r;
  assign o_row_end       = row_end_r;
  assign o_row_damaged   = row_damaged_r;

`ifndef SYNTHESIS
  // Assertions
  a_push_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_push_count) <= LANES);

  a_row_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(o_row_count) <= LANES);

  a_row_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_row_valid |-> o_row_sof_valid || o_row_end_valid || (o_row_count != '0));
`endif

endmodule
