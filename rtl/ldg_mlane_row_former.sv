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
  // Twice the transmit gearbox, which holds the only backlog that reaches the lanes at K words a
  // cycle. Back-to-back short rows then fill at most about half of it.
  localparam int DEPTH = 2 << $clog2(2 * WINDOW);
  localparam int COUNT_BITS = $clog2(DEPTH + 1);
  localparam int PUSH_BITS = $clog2(LANES + 1);
  localparam int POP_BITS = $clog2(WINDOW + 1);

  // Port kinds (data, SOF, END) with damaged payload in the spare code
  typedef enum logic [1:0] {
    ENTRY_DATA    = 2'd0,
    ENTRY_SOF     = 2'd1,
    ENTRY_END     = 2'd2,
    ENTRY_DAMAGED = 2'd3
  } entry_kind_e;

  typedef struct packed {
    entry_kind_e kind;
    word_t word;
  } entry_t;

  localparam int ENTRY_BITS = $bits(entry_t);

  entry_t [LANES-1:0] push_entries;
  entry_t [WINDOW-1:0] window;
  logic [COUNT_BITS-1:0] fifo_count;
  logic [POP_BITS-1:0] pop_count;

  // Window after the SOF
  logic [WINDOW-1:0] present;
  logic sof_take;
  entry_t [LANES:0] body;
  logic [LANES:0] body_present;
  logic [LANES:0] body_payload;

  // Row being formed
  logic emit;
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
      if (i_push_damaged[slot]) begin
        push_entries[slot].kind = ENTRY_DAMAGED;
      end else begin
        push_entries[slot].kind = entry_kind_e'(i_push_kind[slot]);
      end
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

  // Take a leading SOF and line up the words after it
  always_comb begin
    for (int slot = 0; slot < WINDOW; slot++) begin
      present[slot] = COUNT_BITS'(slot) < fifo_count;
    end
    sof_take = present[0] && (window[0].kind == ENTRY_SOF);
    for (int slot = 0; slot <= LANES; slot++) begin
      body[slot] = sof_take ? window[slot+1] : window[slot];
      body_present[slot] = sof_take ? present[slot+1] : present[slot];
      body_payload[slot] = body_present[slot] &&
          ((body[slot].kind == ENTRY_DATA) || (body[slot].kind == ENTRY_DAMAGED));
    end
  end

  // Count the leading payload words and find what stops the row
  always_comb begin
    entry_t stop_entry;
    logic stop_present;
    logic open;
    payload_count = '0;
    open = 1'b1;
    for (int slot = 0; slot < LANES; slot++) begin
      open = open && body_payload[slot];
      payload_count = payload_count + PUSH_BITS'(open);
    end

    stop_entry   = body[payload_count];
    stop_present = body_present[payload_count];
    if (32'(payload_count) == LANES) begin
      // A full row goes out at once and takes an END that is already behind it
      emit     = 1'b1;
      end_take = stop_present && (stop_entry.kind == ENTRY_END);
    end else begin
      emit     = stop_present && ((stop_entry.kind == ENTRY_SOF) || (stop_entry.kind == ENTRY_END));
      end_take = stop_present && (stop_entry.kind == ENTRY_END);
    end
    end_word = stop_entry.word;

    damaged = 1'b0;
    for (int slot = 0; slot < LANES; slot++) begin
      payload[slot] = (PUSH_BITS'(slot) < payload_count) ? body[slot].word : '0;
      damaged = damaged || ((PUSH_BITS'(slot) < payload_count) && (body[slot].kind == ENTRY_DAMAGED));
    end

    pop_count = emit ? (POP_BITS'(sof_take) + POP_BITS'(payload_count) + POP_BITS'(end_take)) : '0;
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
