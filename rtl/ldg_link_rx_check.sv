// Retry receiver frame check

module ldg_link_rx_check
  import ldg_pkg::*;
#(
    parameter int LANES = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_reset,

    // Rows from the multi-lane layer
    input logic                          i_row_valid,
    input logic                          i_row_sof_valid,
    input word_t                         i_row_sof,
    input logic  [$clog2(LANES + 1)-1:0] i_row_count,
    input word_t [            LANES-1:0] i_row_data,
    input logic                          i_row_end_valid,
    input word_t                         i_row_end,
    input logic                          i_row_damaged,

    // Checked rows
    output logic                              o_valid,
    output logic                              o_sof_valid,
    output vc_t                               o_sof_vc,
    output logic                              o_sof_first,
    output logic                              o_sof_bcast,
    output seq_t                              o_sof_seq,
    output logic                              o_sof_good,
    output logic      [$clog2(LANES + 1)-1:0] o_count,
    output word_t     [            LANES-1:0] o_data,
    output logic                              o_end_valid,
    output end_kind_e                         o_end_kind,
    output logic      [                  1:0] o_end_last_bytes_m1,
    output logic                              o_crc_good,
    output logic                              o_damaged
);

  localparam int COUNT_BITS = $clog2(LANES + 1);

  // Word stage, beside the first half of the CRC-16
  logic w_valid_r;
  logic w_sof_valid_r;
  word_t w_sof_r;
  logic [COUNT_BITS-1:0] w_count_r;
  word_t [LANES-1:0] w_data_r;
  logic w_end_valid_r;
  end_kind_e w_end_kind_r;
  logic [1:0] w_end_last_bytes_m1_r;
  logic [15:0] w_end_crc_r;
  logic w_damaged_r;
  logic [15:0] crc_end;

  // Check stage
  // The code and CRC-8 bytes of the SOF are checked on the whole word
  /* verilator lint_off UNUSEDSIGNAL */
  sof_word_t row_sof;
  /* verilator lint_on UNUSEDSIGNAL */
  logic c_valid_r;
  logic c_sof_valid_r;
  vc_t c_sof_vc_r;
  logic c_sof_first_r;
  logic c_sof_bcast_r;
  seq_t c_sof_seq_r;
  logic c_sof_good_r;
  logic [COUNT_BITS-1:0] c_count_r;
  word_t [LANES-1:0] c_data_r;
  logic c_end_valid_r;
  end_kind_e c_end_kind_r;
  logic [1:0] c_end_last_bytes_m1_r;
  logic c_crc_good_r;
  logic c_damaged_r;

  // Chain the CRC-16 as rows arrive, in a word stage and a combine stage
  ldg_crc16_row #(
      .LANES(LANES)
  ) u_crc (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_row_valid),
      .i_sof_valid(i_row_sof_valid),
      .i_sof(i_row_sof),
      .i_data(i_row_data),
      .i_count(i_row_count),
      .i_end(i_row_end[15:0]),
      .o_crc_end(crc_end)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
      c_valid_r <= 1'b0;
    end else begin
      w_valid_r <= i_row_valid && !i_link_reset;
      c_valid_r <= w_valid_r && !i_link_reset;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_row_valid) begin
      w_sof_valid_r <= i_row_sof_valid;
      w_sof_r <= i_row_sof;
      w_count_r <= i_row_count;
      w_data_r <= i_row_data;
      w_end_valid_r <= i_row_end_valid;
      w_end_kind_r <= end_kind_e'(i_row_end[15:14]);
      w_end_last_bytes_m1_r <= i_row_end[9:8];
      w_end_crc_r <= {i_row_end[23:16], i_row_end[31:24]};
      w_damaged_r <= i_row_damaged;
    end
  end

  // Check the SOF and the CRC-16
  assign row_sof = sof_word_t'(w_sof_r);

  always_ff @(posedge i_clk) begin
    if (w_valid_r) begin
      c_sof_valid_r <= w_sof_valid_r;
      c_sof_vc_r <= row_sof.vc;
      c_sof_first_r <= row_sof.first;
      c_sof_bcast_r <= row_sof.bcast;
      c_sof_seq_r <= row_sof.seq;
      c_sof_good_r <= (w_sof_r[7:0] == CODE_SOF) && crc8_ok(w_sof_r);
      c_count_r <= w_count_r;
      c_data_r <= w_data_r;
      c_end_valid_r <= w_end_valid_r;
      c_end_kind_r <= w_end_kind_r;
      c_end_last_bytes_m1_r <= w_end_last_bytes_m1_r;
      c_crc_good_r <= crc_end == w_end_crc_r;
      c_damaged_r <= w_damaged_r;
    end
  end

  assign o_valid = c_valid_r;
  assign o_sof_valid = c_sof_valid_r;
  assign o_sof_vc = c_sof_vc_r;
  assign o_sof_first = c_sof_first_r;
  assign o_sof_bcast = c_sof_bcast_r;
  assign o_sof_seq = c_sof_seq_r;
  assign o_sof_good = c_sof_good_r;
  assign o_count = c_count_r;
  assign o_data = c_data_r;
  assign o_end_valid = c_end_valid_r;
  assign o_end_kind = c_end_kind_r;
  assign o_end_last_bytes_m1 = c_end_last_bytes_m1_r;
  assign o_crc_good = c_crc_good_r;
  assign o_damaged = c_damaged_r;

`ifndef SYNTHESIS
  // Row shape from the multi-lane layer, where the count field can hold more than LANES
  if ((1 << COUNT_BITS) > LANES + 1) begin : g_count_check
    a_row_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_row_valid |-> 32'(i_row_count) <= LANES)
    else $error("row with %0d payload words", i_row_count);
  end
`endif

endmodule
