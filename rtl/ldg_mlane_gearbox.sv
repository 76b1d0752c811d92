// Multi-lane word gearbox FIFO

module ldg_mlane_gearbox #(
    parameter int WIDTH = 35,
    parameter int DEPTH = 32,
    parameter int IN_WORDS = 6,
    parameter int OUT_WORDS = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [$clog2(IN_WORDS+1)-1:0] i_push_count,
    input logic [IN_WORDS-1:0][WIDTH-1:0] i_push_words,

    input logic [$clog2(OUT_WORDS+1)-1:0] i_pop_count,
    output logic [OUT_WORDS-1:0][WIDTH-1:0] o_head_words,
    output logic [$clog2(DEPTH+1)-1:0] o_count
);

  // Word w of the stream sits in bank w mod BANKS, so a cycle touches each bank once
  localparam int PORT_WORDS = (IN_WORDS > OUT_WORDS) ? IN_WORDS : OUT_WORDS;
  localparam int BANK_BITS = $clog2(PORT_WORDS);
  localparam int BANKS = 1 << BANK_BITS;
  localparam int ROWS = DEPTH / BANKS;
  localparam int ROW_BITS = $clog2(ROWS);
  localparam int PTR_BITS = $clog2(DEPTH);
  localparam int COUNT_BITS = $clog2(DEPTH + 1);
  localparam int PUSH_BITS = $clog2(IN_WORDS + 1);

  typedef logic [WIDTH-1:0] entry_t;
  typedef logic [BANK_BITS-1:0] bank_t;
  typedef logic [ROW_BITS-1:0] row_t;

  logic [PTR_BITS-1:0] wr_ptr_r;
  logic [PTR_BITS-1:0] rd_ptr_r;
  logic [COUNT_BITS-1:0] count_r;
  logic [PTR_BITS-1:0] rd_ptr_nxt;
  row_t [BANKS-1:0] rd_row_r;

  // Write side in bank order
  entry_t [BANKS-1:0] push_padded;
  logic [BANKS-1:0] push_mask;
  entry_t [BANKS-1:0] bank_wr_word;
  logic [BANKS-1:0] bank_wr_en;
  row_t [BANKS-1:0] bank_wr_row;

  // Read side in bank order
  entry_t [BANKS-1:0] bank_rd_word;

  bank_t wr_bank;
  row_t wr_row;
  bank_t rd_bank;

  assign wr_bank = wr_ptr_r[BANK_BITS-1:0];
  assign wr_row  = wr_ptr_r[PTR_BITS-1:BANK_BITS];
  assign rd_bank = rd_ptr_r[BANK_BITS-1:0];

  // Pad the pushed words and mark the ones in use
  always_comb begin
    for (int slot = 0; slot < BANKS; slot++) begin
      push_padded[slot] = (slot < IN_WORDS) ? i_push_words[slot] : '0;
      push_mask[slot]   = PUSH_BITS'(slot) < i_push_count;
    end
  end

  // Rotate the pushed words onto their banks
  always_comb begin
    entry_t [BANKS-1:0] words;
    logic [BANKS-1:0] mask;
    words = push_padded;
    mask  = push_mask;
    for (int stage = 0; stage < BANK_BITS; stage++) begin
      entry_t [BANKS-1:0] words_in;
      logic [BANKS-1:0] mask_in;
      words_in = words;
      mask_in  = mask;
      if (wr_bank[stage]) begin
        for (int bank = 0; bank < BANKS; bank++) begin
          words[bank] = words_in[bank_t'(bank-(1<<stage))];
          mask[bank]  = mask_in[bank_t'(bank-(1<<stage))];
        end
      end
    end
    bank_wr_word = words;
    bank_wr_en   = mask;
  end

  // Banks below the write bank take the next row
  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_wr_row[bank] = wr_row + row_t'(bank_t'(bank) < wr_bank);
    end
  end

  // Banks, one write and one read port each
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    entry_t memory[ROWS];

    always_ff @(posedge i_clk) begin
      if (bank_wr_en[bank]) begin
        memory[bank_wr_row[bank]] <= bank_wr_word[bank];
      end
    end

    assign bank_rd_word[bank] = memory[rd_row_r[bank]];
  end

  // Rotate the bank heads back into stream order
  always_comb begin
    entry_t [BANKS-1:0] words;
    words = bank_rd_word;
    for (int stage = 0; stage < BANK_BITS; stage++) begin
      entry_t [BANKS-1:0] words_in;
      words_in = words;
      if (rd_bank[stage]) begin
        for (int slot = 0; slot < BANKS; slot++) begin
          words[slot] = words_in[bank_t'(slot+(1<<stage))];
        end
      end
    end
    for (int slot = 0; slot < OUT_WORDS; slot++) begin
      o_head_words[slot] = words[slot];
    end
  end

  // Pointers
  assign rd_ptr_nxt = PTR_BITS'(rd_ptr_r + PTR_BITS'(i_pop_count));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= PTR_BITS'(wr_ptr_r + PTR_BITS'(i_push_count));
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= COUNT_BITS'(count_r + COUNT_BITS'(i_push_count) - COUNT_BITS'(i_pop_count));
    end
  end

  // Register the read row of each bank so the head is a mux off flops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_row_r <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        rd_row_r[bank] <= rd_ptr_nxt[PTR_BITS-1:BANK_BITS] +
            row_t'(bank_t'(bank) < rd_ptr_nxt[BANK_BITS-1:0]);
      end
    end
  end

  assign o_count = count_r;

`ifndef SYNTHESIS
  // Assertions
  initial begin
    assert (DEPTH == (1 << PTR_BITS))
    else $error("gearbox depth must be a power of two");
    assert (ROWS >= 2)
    else $error("gearbox needs two rows per bank");
    assert (DEPTH >= IN_WORDS + OUT_WORDS)
    else $error("gearbox too shallow");
  end

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) COUNT_BITS'(i_pop_count) <= count_r);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r + COUNT_BITS'(i_push_count) - COUNT_BITS'(i_pop_count) <= COUNT_BITS'(DEPTH));

  a_push_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_push_count) <= IN_WORDS);

  a_pop_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_pop_count) <= OUT_WORDS);

  a_count_tracks_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      PTR_BITS'(wr_ptr_r - rd_ptr_r) == PTR_BITS'(count_r));
`endif

endmodule
