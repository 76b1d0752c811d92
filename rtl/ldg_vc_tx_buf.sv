// Transmit VC buffer

module ldg_vc_tx_buf
  import ldg_pkg::*;
#(
    parameter int LANES = 4,
    parameter int VCS = 4,
    parameter int TX_FRAMES = 4
) (
    input logic i_user_clk,
    input logic i_user_rst_n,
    input logic i_link_clk,
    input logic i_link_rst_n,

    // AXI4-Stream transmit ports
    input  logic [VCS-1:0]                           i_tx_tvalid,
    output logic [VCS-1:0]                           o_tx_tready,
    input  logic [VCS-1:0][     LANES*WORD_BITS-1:0] i_tx_tdata,
    input  logic [VCS-1:0][LANES*BYTES_PER_WORD-1:0] i_tx_tkeep,
    input  logic [VCS-1:0]                           i_tx_tlast,
    input  logic [VCS-1:0]                           i_tx_tuser,

    // Framer
    input  logic                                                           i_link_reset,
    input  logic [                               5:0]                      i_frame_rows,
    output logic [                           VCS-1:0]                      o_vc_ready,
    input  logic                                                           i_rd_en,
    input  vc_t                                                            i_rd_vc,
    output logic                                                           o_rd_last_ahead,
    output logic                                                           o_rd_valid,
    output logic [                         LANES-1:0][      WORD_BITS-1:0] o_rd_data,
    output logic                                                           o_rd_last,
    output logic [$clog2(LANES*BYTES_PER_WORD+1)-1:0]                      o_rd_bytes,
    output logic                                                           o_rd_user_error,
    output logic                                                           o_rd_corrected,
    output logic                                                           o_rd_fail,
    output logic                                                           o_rd_held_end,
    input  logic [                           VCS-1:0][DROP_COUNT_BITS-1:0] i_ends_acked,
    output logic [                           VCS-1:0]                      o_drop_event
);

  localparam int REGION_ROWS = TX_FRAMES * unit_rows(LANES);
  localparam int RAM_WORDS = VCS * REGION_ROWS;
  localparam int RAM_ADDR_BITS = $clog2(RAM_WORDS);
  localparam int VC_INDEX_BITS = (VCS > 1) ? $clog2(VCS) : 1;
  localparam int BYTE_INDEX_BITS = $clog2(LANES * BYTES_PER_WORD);
  localparam int ROW_BYTES_BITS = $clog2(LANES * BYTES_PER_WORD + 1);
  localparam int SIDEBAND_BITS = BYTE_INDEX_BITS + 2;
  localparam int RAM_WIDTH = LANES * secded_width(WORD_BITS) + secded_width(SIDEBAND_BITS);

  typedef logic [CREDIT_BITS-1:0] count_t;

  typedef struct packed {
    logic user;
    logic [BYTE_INDEX_BITS-1:0] bytes_m1;
    logic last;
  } sideband_t;

  // Session
  logic user_req;
  logic user_open;
  logic user_rebase;
  logic user_rebase_r;
  logic user_rebase_start;
  logic user_link_down;
  logic link_ack;
  logic link_open;
  logic link_flush;
  logic link_flush_settled;
  logic link_flush_done;
  logic link_release;
  logic link_release_r;
  logic link_settle_start;

  // Crossing state
  count_t [VCS-1:0] user_written;
  count_t [VCS-1:0] link_written;
  count_t [VCS-1:0] link_retired;
  count_t [VCS-1:0] user_retired;
  logic [VCS-1:0][REGION_ROWS-1:0] last_flags;
  count_t [VCS-1:0] ends_held;
  logic user_ends_valid;
  logic user_ends_pending;
  logic user_offer_taken;
  logic link_ends_valid;
  logic link_offer_taken;
  count_t [VCS-1:0] ends_unwritten;

  // RAM ports
  logic ram_wr_en;
  logic [RAM_ADDR_BITS-1:0] ram_wr_addr;
  logic [LANES-1:0][WORD_BITS-1:0] ram_wr_words;
  sideband_t ram_wr_sideband;
  logic [RAM_WIDTH-1:0] ram_wr_data;
  logic ram_rd_en;
  logic [RAM_ADDR_BITS-1:0] ram_rd_addr;
  logic [RAM_WIDTH-1:0] ram_rd_data;
  logic ram_rd_capture;
  logic [LANES-1:0][WORD_BITS-1:0] dec_words;
  sideband_t dec_sideband;
  logic dec_corrected;
  logic dec_fail;
  logic [LANES-1:0][WORD_BITS-1:0] dec_words_r;
  sideband_t dec_sideband_r;
  logic dec_corrected_r;
  logic dec_fail_r;

  // Sessions
  // The up state and the user-back strobe are used by the receive buffer only.
  /* verilator lint_off PINCONNECTEMPTY */
  ldg_vc_session_user u_session_user (
      .i_clk         (i_user_clk),
      .i_rst_n       (i_user_rst_n),
      .i_link_rst_n  (i_link_rst_n),
      .i_ack         (link_ack),
      .i_hold        (user_ends_pending),
      .o_req         (user_req),
      .o_open        (user_open),
      .o_up          (),
      .o_rebase      (user_rebase),
      .o_rebase_start(user_rebase_start),
      .o_link_down   (user_link_down)
  );

  ldg_vc_session_link u_session_link (
      .i_clk          (i_link_clk),
      .i_rst_n        (i_link_rst_n),
      .i_req          (user_req),
      .i_flush_done   (link_flush_done),
      .i_rebase_done  (1'b1),
      .o_ack          (link_ack),
      .o_open         (link_open),
      .o_flush        (link_flush),
      .o_flush_settled(link_flush_settled),
      .o_release      (link_release),
      .o_user_back    (),
      .o_settle_start (link_settle_start)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Hold the count crossings in reset for a cycle after each re-base
  always_ff @(posedge i_user_clk) begin
    user_rebase_r <= user_rebase;
  end

  always_ff @(posedge i_link_clk) begin
    link_release_r <= link_release;
  end

  // User side
  ldg_vc_tx_write #(
      .LANES(LANES),
      .VCS(VCS),
      .REGION_ROWS(REGION_ROWS),
      .COUNT_BITS(CREDIT_BITS),
      .VC_INDEX_BITS(VC_INDEX_BITS),
      .RAM_ADDR_BITS(RAM_ADDR_BITS),
      .BYTE_INDEX_BITS(BYTE_INDEX_BITS)
  ) u_write (
      .i_clk            (i_user_clk),
      .i_rst_n          (i_user_rst_n),
      .i_open           (user_open),
      .i_rebase         (user_rebase),
      .i_rebase_start   (user_rebase_start),
      .i_link_down      (user_link_down),
      .i_tx_tvalid      (i_tx_tvalid),
      .o_tx_tready      (o_tx_tready),
      .i_tx_tdata       (i_tx_tdata),
      .i_tx_tkeep       (i_tx_tkeep),
      .i_tx_tlast       (i_tx_tlast),
      .i_tx_tuser       (i_tx_tuser),
      .i_retired        (user_retired),
      .o_written        (user_written),
      .o_last_flags     (last_flags),
      .o_ends_held      (ends_held),
      .o_ends_valid     (user_ends_valid),
      .i_offer_taken    (user_offer_taken),
      .o_ends_pending   (user_ends_pending),
      .o_ends_unwritten (ends_unwritten),
      .o_ram_wr_en      (ram_wr_en),
      .o_ram_wr_addr    (ram_wr_addr),
      .o_ram_wr_words   (ram_wr_words),
      .o_ram_wr_last    (ram_wr_sideband.last),
      .o_ram_wr_bytes_m1(ram_wr_sideband.bytes_m1),
      .o_ram_wr_user    (ram_wr_sideband.user)
  );

  // Cross the counts
  for (genvar v = 0; v < VCS; v++) begin : g_cross
    ldg_cdc_count #(
        .WIDTH(CREDIT_BITS)
    ) u_written_cross (
        .i_src_clk  (i_user_clk),
        .i_src_rst_n(!user_rebase_r),
        .i_src_count(user_written[v]),
        .i_dst_clk  (i_link_clk),
        .i_dst_rst_n(i_link_rst_n),
        .o_dst_count(link_written[v])
    );

    ldg_cdc_count #(
        .WIDTH(CREDIT_BITS)
    ) u_retired_cross (
        .i_src_clk  (i_link_clk),
        .i_src_rst_n(!link_release_r),
        .i_src_count(link_retired[v]),
        .i_dst_clk  (i_user_clk),
        .i_dst_rst_n(i_user_rst_n),
        .o_dst_count(user_retired[v])
    );
  end

  // Cross the offer of held ends and its taken flag
  // The offer's synchronizer runs through a link-domain reset, so that the
  // taken flag, which that reset keeps, still sees a withdrawn offer. The
  // taken flag reads as set while the user domain is in reset, so that no
  // offer is raised before the flag is known.
  ldg_sync #(
      .WIDTH(1),
      .STAGES(2),
      .RESET_VALUE(1'b0)
  ) u_ends_valid_sync (
      .i_clk  (i_link_clk),
      .i_rst_n(1'b1),
      .i_data (user_ends_valid),
      .o_data (link_ends_valid)
  );

  ldg_sync #(
      .WIDTH(1),
      .STAGES(2),
      .RESET_VALUE(1'b1)
  ) u_offer_taken_sync (
      .i_clk  (i_user_clk),
      .i_rst_n(i_user_rst_n),
      .i_data (link_offer_taken),
      .o_data (user_offer_taken)
  );

  // Encode the row
  ldg_row_enc #(
      .WORDS(LANES),
      .WORD_BITS(WORD_BITS),
      .SIDEBAND_BITS(SIDEBAND_BITS)
  ) u_enc (
      .i_words   (ram_wr_words),
      .i_sideband(ram_wr_sideband),
      .o_code    (ram_wr_data)
  );

  // Shared RAM
  ldg_ram_2p #(
      .WORDS(RAM_WORDS),
      .WIDTH(RAM_WIDTH)
  ) u_ram (
      .i_wr_clk (i_user_clk),
      .i_wr_en  (ram_wr_en),
      .i_wr_addr(ram_wr_addr),
      .i_wr_data(ram_wr_data),
      .i_rd_clk (i_link_clk),
      .i_rd_en  (ram_rd_en),
      .i_rd_addr(ram_rd_addr),
      .o_rd_data(ram_rd_data)
  );

  // Decode the row as it leaves the RAM
  // The decoded row is registered, not the code, so that the fail flag leaves
  // a flop on its way to the framer. The TX macro's access leaves room for the
  // decoder in the read cycle.
  /* verilator lint_off PINCONNECTEMPTY */
  ldg_row_dec #(
      .WORDS(LANES),
      .WORD_BITS(WORD_BITS),
      .SIDEBAND_BITS(SIDEBAND_BITS)
  ) u_dec (
      .i_code         (ram_rd_data),
      .o_words        (dec_words),
      .o_sideband     (dec_sideband),
      .o_word_fail    (),
      .o_sideband_fail(),
      .o_corrected    (dec_corrected),
      .o_fail         (dec_fail)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Register the decoded row
  always_ff @(posedge i_link_clk) begin
    if (ram_rd_capture) begin
      dec_words_r     <= dec_words;
      dec_sideband_r  <= dec_sideband;
      dec_corrected_r <= dec_corrected;
      dec_fail_r      <= dec_fail;
    end
  end

  // Link side
  ldg_vc_tx_read #(
      .LANES(LANES),
      .VCS(VCS),
      .REGION_ROWS(REGION_ROWS),
      .COUNT_BITS(CREDIT_BITS),
      .VC_INDEX_BITS(VC_INDEX_BITS),
      .RAM_ADDR_BITS(RAM_ADDR_BITS),
      .BYTE_INDEX_BITS(BYTE_INDEX_BITS),
      .ROW_BYTES_BITS(ROW_BYTES_BITS)
  ) u_read (
      .i_clk           (i_link_clk),
      .i_rst_n         (i_link_rst_n),
      .i_open          (link_open),
      .i_flush         (link_flush),
      .i_flush_settled (link_flush_settled),
      .i_release       (link_release),
      .i_settle_start  (link_settle_start),
      .o_flush_done    (link_flush_done),
      .i_written       (link_written),
      .i_last_flags    (last_flags),
      .i_ends_held     (ends_held),
      .i_ends_valid    (link_ends_valid),
      .o_offer_taken   (link_offer_taken),
      .i_ends_unwritten(ends_unwritten),
      .o_retired       (link_retired),
      .i_link_reset    (i_link_reset),
      .i_frame_rows    (i_frame_rows),
      .o_vc_ready      (o_vc_ready),
      .i_rd_en         (i_rd_en),
      .i_rd_vc         (VC_INDEX_BITS'(i_rd_vc)),
      .o_rd_last_ahead (o_rd_last_ahead),
      .o_rd_valid      (o_rd_valid),
      .o_rd_data       (o_rd_data),
      .o_rd_last       (o_rd_last),
      .o_rd_bytes      (o_rd_bytes),
      .o_rd_user_error (o_rd_user_error),
      .o_rd_corrected  (o_rd_corrected),
      .o_rd_fail       (o_rd_fail),
      .o_rd_held_end   (o_rd_held_end),
      .i_ends_acked    (i_ends_acked),
      .o_drop_event    (o_drop_event),
      .o_ram_rd_en     (ram_rd_en),
      .o_ram_rd_addr   (ram_rd_addr),
      .o_ram_rd_capture(ram_rd_capture),
      .i_dec_words     (dec_words_r),
      .i_dec_last      (dec_sideband_r.last),
      .i_dec_bytes_m1  (dec_sideband_r.bytes_m1),
      .i_dec_user      (dec_sideband_r.user),
      .i_dec_corrected (dec_corrected_r),
      .i_dec_fail      (dec_fail_r)
  );

`ifndef SYNTHESIS
  // Reads name an existing VC
  a_rd_vc_range :
  assert property (@(posedge i_link_clk) disable iff (!i_link_rst_n) i_rd_en |-> 32'(i_rd_vc) < VCS)
  else $error("read of VC %0d past the last VC", i_rd_vc);
`endif

endmodule
