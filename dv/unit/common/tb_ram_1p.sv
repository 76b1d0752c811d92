// One-port RAM unit test

`timescale 1ns / 1ps

module tb_ram_1p #(
    parameter int WORDS = 256,
    parameter int WIDTH = 39,
    parameter int OPERATIONS = 20000
);

  localparam int ADDR_BITS = $clog2(WORDS);
  localparam int CYCLE_LIMIT = 4 * OPERATIONS + 1000;

  // Shape rule, restated from the wrapper's documentation
  localparam bit MACRO = WORDS * WIDTH > 4096;
  localparam int MACRO_WIDTH = (WIDTH <= 32) ? 32 : 64;
  localparam int MACRO_DEPTH = (WORDS <= 256) ? 256 : (WORDS <= 512) ? 512 : 1024;
  localparam int ROWS = (WORDS + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;

  typedef logic [WIDTH-1:0] word_t;

  logic                  clk = 1'b0;
  logic                  en;
  logic                  we;
  logic  [ADDR_BITS-1:0] addr;
  word_t                 wdata;
  word_t                 rdata;

  word_t                 model      [WORDS];
  bit                    written    [WORDS];
  int                    cycles;

  ldg_ram_1p #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  always #5 clk = !clk;

  task automatic fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endtask

  // Cycle watchdog
  always @(posedge clk) begin
    cycles++;
    if (cycles > CYCLE_LIMIT) fail("watchdog expired");
  end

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

  function automatic word_t random_word();
    word_t value;
    for (int b = 0; b < WIDTH; b += 32) value = (value << 32) | word_t'($urandom);
    return value;
  endfunction

  // One access per cycle, with the expected read data checked a cycle later
  task automatic access (bit do_enable, bit do_write, int address, word_t data);
    word_t expected;
    bit    check;
    en    <= do_enable;
    we    <= do_write;
    addr  <= ADDR_BITS'(address);
    wdata <= data;
    check = do_enable && !do_write && written[address];
    if (do_enable && do_write) begin
      model[address]   = data;
      written[address] = 1'b1;
    end
    expected = model[address];
    @(posedge clk);
    #1;
    if (check && rdata !== expected) begin
      fail($sformatf("read of %0d gave %h, expected %h", address, rdata, expected));
    end
  endtask

  initial begin
    int    seed = 1;
    int    reads;
    word_t held;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("ram_1p: WORDS=%0d WIDTH=%0d %s, seed=%0d", WORDS, WIDTH, MACRO ? $sformatf
             ("%0d x %0d macros of %0dx%0d", ROWS, COLUMNS, MACRO_DEPTH, MACRO_WIDTH) : "flops",
             seed);
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    @(posedge clk);

    // Fill every word
    for (int a = 0; a < WORDS; a++) access (1'b1, 1'b1, a, random_word());
    $display("ram_1p: filled %0d words", WORDS);

    // Random mix of reads, writes and idle cycles
    for (int op = 0; op < OPERATIONS; op++) begin
      automatic int kind = $urandom_range(9);
      automatic int address = $urandom_range(WORDS - 1);
      if (kind < 4) begin
        access (1'b1, 1'b0, address, random_word());
        reads++;
      end else if (kind < 8) begin
        access (1'b1, 1'b1, address, random_word());
      end else begin
        // Output holds through idle and write cycles
        held = rdata;
        access (kind == 8, 1'b1, address, random_word());
        if (rdata !== held) fail("read data changed without a read");
      end
      if (op % 5000 == 4999) $display("ram_1p: %0d operations, %0d reads", op + 1, reads);
    end

    // Flip single bits in the array and read them back
    for (int k = 0; k < 200; k++) begin
      flip_address = $urandom_range(WORDS - 1);
      flip_bit = $urandom_range(WIDTH - 1);
      ->flip_request;
      #1;
      model[flip_address][flip_bit] ^= 1'b1;
      access (1'b1, 1'b0, flip_address, '0);
    end
    $display("ram_1p: 200 injected bit errors read back");

    $display("TEST PASSED");
    $finish;
  end

endmodule
