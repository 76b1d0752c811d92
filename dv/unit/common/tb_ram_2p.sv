// Two-port RAM unit test

`timescale 1ns / 1ps

module tb_ram_2p #(
    parameter int WORDS = 1024,
    parameter int WIDTH = 39,
    parameter int OPERATIONS = 20000
);

  localparam int ADDR_BITS = $clog2(WORDS);
  localparam int CYCLE_LIMIT = 8 * OPERATIONS + 8 * WORDS + 1000;

  // Shape rule, restated from the wrapper's documentation
  localparam bit MACRO = WORDS * WIDTH > 4096;
  localparam int MACRO_WIDTH = 32;
  localparam int MACRO_DEPTH = (WORDS <= 256) ? 256 : (WORDS <= 512) ? 512 : 1024;
  localparam int ROWS = (WORDS + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;

  typedef logic [WIDTH-1:0] word_t;

  logic                    wr_clk = 1'b0;
  logic                    wr_en;
  logic    [ADDR_BITS-1:0] wr_addr;
  word_t                   wr_data;
  logic                    rd_clk = 1'b0;
  logic                    rd_en;
  logic    [ADDR_BITS-1:0] rd_addr;
  word_t                   rd_data;

  word_t                   model         [WORDS];
  realtime                 last_write    [WORDS];
  int                      wr_period;
  int                      rd_period;
  int                      rd_cycles;
  bit                      filled;
  bit                      writer_done;

  ldg_ram_2p #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_wr_clk (wr_clk),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data),
      .i_rd_clk (rd_clk),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data)
  );

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  // Unrelated clocks
  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    wr_period = 2 * $urandom_range(2000, 9000);
    rd_period = 2 * $urandom_range(2000, 9000);
    $display("ram_2p: WORDS=%0d WIDTH=%0d %s, write %0d ps, read %0d ps, seed=%0d", WORDS, WIDTH,
             MACRO ? $sformatf("%0d x %0d macros of %0dx%0d", ROWS, COLUMNS, MACRO_DEPTH,
                               MACRO_WIDTH) : "flops", wr_period, rd_period, seed);
    fork
      forever #(wr_period * 1ps / 2) wr_clk = !wr_clk;
      forever #(rd_period * 1ps / 2) rd_clk = !rd_clk;
    join_none
  end

  // Cycle watchdog
  always @(posedge rd_clk) begin
    rd_cycles++;
    if (rd_cycles > CYCLE_LIMIT) fail("watchdog expired");
  end

  function automatic word_t random_word();
    word_t value;
    for (int b = 0; b < WIDTH; b += 32) value = (value << 32) | word_t'($urandom);
    return value;
  endfunction

  // Bit injection through the documented array paths
  int   flip_address;
  int   flip_bit;
  event flip_request;

  if (!MACRO) begin : g_flip_flop
    always @(flip_request) u_dut.g_flop.memory[flip_address][flip_bit] ^= 1'b1;
  end else begin : g_flip_macro
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        always @(flip_request) begin
          if (flip_address / MACRO_DEPTH == r && flip_bit / MACRO_WIDTH == c) begin
            u_dut.g_macro.g_row[r].g_column[c].g_shape.u_macro.memory[flip_address % MACRO_DEPTH][flip_bit % MACRO_WIDTH] ^= 1'b1;
          end
        end
      end
    end
  end

  // Writer: fill, then random writes with random gaps
  initial begin
    wr_en   = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    @(posedge wr_clk);
    for (int a = 0; a < WORDS + OPERATIONS; a++) begin
      automatic int address = (a < WORDS) ? a : $urandom_range(WORDS - 1);
      automatic word_t data = random_word();
      automatic bit enable = (a < WORDS) || ($urandom_range(3) != 0);
      wr_en   <= enable;
      wr_addr <= ADDR_BITS'(address);
      wr_data <= data;
      @(posedge wr_clk);
      if (enable) begin
        model[address] = data;
        last_write[address] = $realtime;
      end
      if (a == WORDS - 1) filled = 1'b1;
    end
    wr_en <= 1'b0;
    writer_done = 1'b1;
  end

  // Reader: random reads of words not written in the last two write cycles
  initial begin
    int reads;
    int skipped;
    rd_en   = 1'b0;
    rd_addr = '0;
    wait (filled);
    @(posedge rd_clk);
    while (!writer_done || reads < OPERATIONS / 2) begin
      automatic int address = $urandom_range(WORDS - 1);
      automatic word_t expected;
      automatic bit enable = $urandom_range(3) != 0;
      automatic word_t held = rd_data;
      rd_en   <= enable;
      rd_addr <= ADDR_BITS'(address);
      @(posedge rd_clk);
      expected = model[address];
      #1;
      if (enable && $realtime - last_write[address] > 2.0 * wr_period * 1ps + 2.0 * rd_period * 1ps) begin
        reads++;
        if (rd_data !== expected) begin
          fail($sformatf("read of %0d gave %h, expected %h", address, rd_data, expected));
        end
        if (reads % 5000 == 0) $display("ram_2p: %0d reads checked", reads);
      end else if (enable) begin
        skipped++;
      end else if (rd_data !== held) begin
        fail("read data changed without a read");
      end
    end
    rd_en <= 1'b0;
    $display("ram_2p: %0d reads checked, %0d skipped next to a write", reads, skipped);

    // Flip single bits in the array and read them back
    for (int k = 0; k < 200; k++) begin
      flip_address = $urandom_range(WORDS - 1);
      flip_bit = $urandom_range(WIDTH - 1);
      ->flip_request;
      #1;
      model[flip_address][flip_bit] ^= 1'b1;
      rd_en   <= 1'b1;
      rd_addr <= ADDR_BITS'(flip_address);
      @(posedge rd_clk);
      rd_en <= 1'b0;
      #1;
      if (rd_data !== model[flip_address]) fail("injected bit error not read back");
    end
    $display("ram_2p: 200 injected bit errors read back");

    $display("TEST PASSED");
    $finish;
  end

endmodule
