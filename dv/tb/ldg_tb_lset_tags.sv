// ALIGN interval of each lane-set tag, from the LSET words on the line

module ldg_tb_lset_tags
  import ldg_tb_pkg::*;
#(
    parameter int ENDS  = 2,
    parameter int LANES = 4
) (
    input logic i_clk,
    input logic [ENDS-1:0] i_link_rst_n,
    input wire [LANES-1:0][31:0] i_tx_data[ENDS],
    input wire [LANES-1:0][3:0] i_tx_k[ENDS],
    input wire [LANES-1:0] i_tx_quiet[ENDS],
    input wire [LANES-1:0] i_pd[ENDS],
    output int o_interval[16]
);

  localparam int RESET_INTERVAL = 64;
  localparam int KIND_REQUEST = 1;
  localparam int KIND_ACCEPT = 2;

  // Header of the LSET message each end is sending, and the intervals that its requests name
  int header_kind[ENDS];
  bit header_automatic[ENDS];
  logic [3:0] header_tag[ENDS];
  bit header_open[ENDS];
  int requested[ENDS][16];
  bit trace = 1'b0;

  initial begin
    trace = $test$plusargs("LANE_TRACE");
    for (int t = 0; t < 16; t++) o_interval[t] = RESET_INTERVAL;
    for (int e = 0; e < ENDS; e++) begin
      header_open[e] = 1'b0;
      for (int t = 0; t < 16; t++) requested[e][t] = RESET_INTERVAL;
    end
  end

  // Bind a tag to the interval of the table that it names
  function automatic void bind_tag(input logic [3:0] tag, input int interval, input string why);
    if (trace && o_interval[tag] != interval)
      $display("  LSET tag %0d names interval %0d (%s)", tag, interval, why);
    o_interval[tag] = interval;
  endfunction

  // Read one word per row of each end, from the lowest lane that carries a good LSET word.
  // A manual request binds its tag when the far end accepts it. An automatic request carries
  // the interval in force, and its sender can commit it before any accept, so it binds at once.
  always @(posedge i_clk) begin
    logic [31:0] word;
    int other;
    for (int e = 0; e < ENDS; e++) begin
      other = ENDS - 1 - e;
      if (i_link_rst_n !== '1) begin
        header_open[e] = 1'b0;
        bind_tag(4'h0, RESET_INTERVAL, "reset");
        continue;
      end
      for (int l = 0; l < LANES; l++) begin
        if (i_tx_quiet[e][l] !== 1'b0 || i_pd[e][l] !== 1'b0 || i_tx_k[e][l] !== 4'b0001) continue;
        word = i_tx_data[e][l];
        if (crc8(word) != word[31:24]) continue;
        if (word[7:0] == 8'h9C) begin
          header_kind[e] = int'(word[9:8]);
          header_automatic[e] = word[10];
          header_tag[e] = word[19:16];
          header_open[e] = 1'b1;
          if (header_kind[e] == KIND_ACCEPT)
            bind_tag(header_tag[e], requested[other][header_tag[e]], "accepted");
          break;
        end
        if (word[7:0] == 8'hFE && header_open[e]) begin
          header_open[e] = 1'b0;
          if (header_kind[e] == KIND_REQUEST) begin
            requested[e][header_tag[e]] = int'(word[15:8]);
            if (header_automatic[e]) bind_tag(header_tag[e], int'(word[15:8]), "automatic request");
          end
          break;
        end
      end
    end
  end

endmodule
