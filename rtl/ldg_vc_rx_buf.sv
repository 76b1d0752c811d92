// Receive VC buffer

module ldg_vc_rx_buf
  import ldg_pkg::*;
#(
    parameter int LANES = 4,
    parameter int VCS = 4,
    parameter int RX_FRAMES = 16
) (
    input logic i_user_clk,
    input logic i_user_rst_n,
    input logic i_link_clk,
    input logic i_link_rst_n,

    // Retry layer
    input  logic                                                        i_link_reset,
    input  logic                                                        i_wr_valid,
    input  vc_t                                                         i_wr_vc,
    input  logic    [                         LANES-1:0][WORD_BITS-1:0] i_wr_data,
    input  logic                                                        i_wr_last,
    input  logic    [$clog2(LANES*BYTES_PER_WORD+1)-1:0]                i_wr_bytes,
    input  logic                                                        i_wr_error,
    input  logic                                                        i_commit,
    input  logic                                                        i_rewind,
    input  vc_t                                                         i_frame_vc,
    input  logic                                                        i_free_valid,
    input  vc_t                                                         i_free_vc,
    input  logic    [                               5:0]                i_free_rows,
    output credit_t [                           VCS-1:0]                o_credit_limit,
    output logic    [                           VCS-1:0]                o_emptied,

    // AXI4-Stream receive ports
    output logic [VCS-1:0]                           o_rx_tvalid,
    input  logic [VCS-1:0]                           i_rx_tready,
    output logic [VCS-1:0][     LANES*WORD_BITS-1:0] o_rx_tdata,
    output logic [VCS-1:0][LANES*BYTES_PER_WORD-1:0] o_rx_tkeep,
    output logic [VCS-1:0]                           o_rx_tlast,
    output logic [VCS-1:0]                           o_rx_tuser,

    // Statistics, user clock
    output logic [1:0] o_edac_correct,
    output logic [1:0] o_edac_fail,

    // Statistics, link clock
    output logic [VCS-1:0] o_drop_rx_reset
);

  localparam int REGION_ROWS = RX_FRAMES * unit_rows(LANES);
  localparam int RAM_WORDS = VCS * REGION_ROWS;
  localparam int RAM_ADDR_BITS = $clog2(RAM_WORDS);
  localparam int VC_INDEX_BITS = (VCS > 1) ? $clog2(VCS) : 1;
  localparam int ROW_BYTES_BITS = $clog2(LANES * BYTES_PER_WORD + 1);
  localparam int STORED_WORD_BITS = WORD_BITS + 1;
  localparam int SIDEBAND_BITS = ROW_BYTES_BITS + 3;
  localparam int RAM_WIDTH = LANES * secded_width(STORED_WORD_BITS) + secded_width(SIDEBAND_BITS);

  typedef logic [CREDIT_BITS-1:0] count_t;

  typedef struct packed {
    logic toggle;
    logic error;
    logic [ROW_BYTES_BITS-1:0] bytes;
    logic last;
  } sideband_t;

  typedef struct packed {
    logic toggle;
    logic [WORD_BITS-1:0] data;
  } stored_word_t;

  // Session
  logic user_req;
  logic user_open;
  logic user_up;
  logic user_rebase;
  logic user_rebase_r;
  logic user_rebase_start;
  logic user_link_down;
  logic link_ack;
  logic link_open;
  logic link_flush;
  logic link_flush_settled;
  logic link_flush_done;
  logic link_rebase_done;
  logic link_release;
  logic link_user_back;

  // Crossing counts and packets emptied by a reset
  count_t [VCS-1:0] ends_emptied;
  logic [VCS-1:0] emptied_packet;
  count_t [VCS-1:0] ends_lost;
  count_t [VCS-1:0] drops_found;
  count_t [VCS-1:0] ends_taken;
  logic user_ends_valid;
  logic user_ends_pending;
  logic user_offer_taken;
  logic ends_valid;
  logic offer_taken_r;
  logic use_taken;
  logic link_seen_r;
  count_t [VCS-1:0] drops_left_r;
  logic [VCS-1:0] drop_made;
  logic settled_r;
  logic link_settle_start;
  count_t [VCS-1:0] link_visible;
  logic [VCS-1:0] link_visible_clear;
  count_t [VCS-1:0] user_visible;
  count_t [VCS-1:0] user_retired;
  count_t [VCS-1:0] link_retired;

  // RAM ports
  logic [RAM_ADDR_BITS-1:0] ram_wr_addr;
  stored_word_t [LANES-1:0] ram_wr_words;
  sideband_t ram_wr_sideband;
  logic [RAM_WIDTH-1:0] ram_wr_data;
  logic ram_rd_en;
  logic [RAM_ADDR_BITS-1:0] ram_rd_addr;
  logic [RAM_WIDTH-1:0] ram_rd_data;
  logic ram_rd_capture;
  logic [RAM_WIDTH-1:0] ram_rd_code_r;
  stored_word_t [LANES-1:0] dec_words;
  logic [LANES-1:0][WORD_BITS-1:0] dec_data;
  logic [LANES-1:0] dec_word_toggle;
  sideband_t dec_sideband;
  logic [LANES-1:0] dec_word_fail;
  logic dec_sideband_fail;
  logic dec_corrected;

  // Sessions
  ldg_vc_session_user u_session_user (
      .i_clk         (i_user_clk),
      .i_rst_n       (i_user_rst_n),
      .i_link_rst_n  (i_link_rst_n),
      .i_ack         (link_ack),
      .i_hold        (user_ends_pending),
      .o_req         (user_req),
      .o_open        (user_open),
      .o_up          (user_up),
      .o_rebase      (user_rebase),
      .o_rebase_start(user_rebase_start),
      .o_link_down   (user_link_down)
  );

  ldg_vc_session_link u_session_link (
      .i_clk          (i_link_clk),
      .i_rst_n        (i_link_rst_n),
      .i_req          (user_req),
      .i_flush_done   (link_flush_done),
      .i_rebase_done  (link_rebase_done),
      .o_ack          (link_ack),
      .o_open         (link_open),
      .o_flush        (link_flush),
      .o_flush_settled(link_flush_settled),
      .o_release      (link_release),
      .o_user_back    (link_user_back),
      .o_settle_start (link_settle_start)
  );

  // Hold the read count crossing in reset for a cycle after each re-base
  always_ff @(posedge i_user_clk) begin
    user_rebase_r <= user_rebase;
  end

  // Link side
  ldg_vc_rx_write #(
      .LANES(LANES),
      .VCS(VCS),
      .REGION_ROWS(REGION_ROWS),
      .COUNT_BITS(CREDIT_BITS),
      .VC_INDEX_BITS(VC_INDEX_BITS),
      .RAM_ADDR_BITS(RAM_ADDR_BITS),
      .ROW_BYTES_BITS(ROW_BYTES_BITS)
  ) u_write (
      .i_clk           (i_link_clk),
      .i_rst_n         (i_link_rst_n),
      .i_open          (link_open),
      .i_flush         (link_flush),
      .i_flush_settled (link_flush_settled),
      .i_release       (link_release),
      .i_user_back     (link_user_back),
      .o_flush_done    (link_flush_done),
      .o_rebase_done   (link_rebase_done),
      .i_link_reset    (i_link_reset),
      .i_wr_valid      (i_wr_valid),
      .i_wr_vc         (VC_INDEX_BITS'(i_wr_vc)),
      .i_wr_last       (i_wr_last),
      .i_wr_bytes      (i_wr_bytes),
      .i_commit        (i_commit),
      .i_rewind        (i_rewind),
      .i_frame_vc      (VC_INDEX_BITS'(i_frame_vc)),
      .i_free_valid    (i_free_valid),
      .i_free_vc       (VC_INDEX_BITS'(i_free_vc)),
      .i_free_rows     (i_free_rows),
      .i_retired       (link_retired),
      .o_visible       (link_visible),
      .o_visible_clear (link_visible_clear),
      .o_credit_limit  (o_credit_limit),
      .o_emptied       (o_emptied),
      .i_settle_start  (link_settle_start),
      .o_ends_emptied  (ends_emptied),
      .o_emptied_packet(emptied_packet),
      .o_ram_wr_addr   (ram_wr_addr),
      .o_ram_wr_toggle (ram_wr_sideband.toggle)
  );

  // Encode the row
  assign ram_wr_sideband.error = i_wr_error;
  assign ram_wr_sideband.bytes = i_wr_bytes;
  assign ram_wr_sideband.last  = i_wr_last;

  // Copy the packet toggle into every word
  // The flush can then place a row whose sideband is uncorrectable.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      ram_wr_words[lane].toggle = ram_wr_sideband.toggle;
      ram_wr_words[lane].data   = i_wr_data[lane];
    end
  end

  ldg_row_enc #(
      .WORDS(LANES),
      .WORD_BITS(STORED_WORD_BITS),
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
      .i_wr_clk (i_link_clk),
      .i_wr_en  (i_wr_valid),
      .i_wr_addr(ram_wr_addr),
      .i_wr_data(ram_wr_data),
      .i_rd_clk (i_user_clk),
      .i_rd_en  (ram_rd_en),
      .i_rd_addr(ram_rd_addr),
      .o_rd_data(ram_rd_data)
  );

  // Cross the counts
  for (genvar v = 0; v < VCS; v++) begin : g_cross
    ldg_cdc_count #(
        .WIDTH(CREDIT_BITS)
    ) u_visible_cross (
        .i_src_clk  (i_link_clk),
        .i_src_rst_n(!link_visible_clear[v]),
        .i_src_count(link_visible[v]),
        .i_dst_clk  (i_user_clk),
        .i_dst_rst_n(i_user_rst_n),
        .o_dst_count(user_visible[v])
    );

    ldg_cdc_count #(
        .WIDTH(CREDIT_BITS)
    ) u_retired_cross (
        .i_src_clk  (i_user_clk),
        .i_src_rst_n(!user_rebase_r),
        .i_src_count(user_retired[v]),
        .i_dst_clk  (i_link_clk),
        .i_dst_rst_n(i_link_rst_n),
        .o_dst_count(link_retired[v])
    );
  end

  // Register the RAM output ahead of the decoder
  // The macro read access alone takes most of the user clock period.
  always_ff @(posedge i_user_clk) begin
    if (ram_rd_capture) begin
      ram_rd_code_r <= ram_rd_data;
    end
  end

  // Decode the row
  /* verilator lint_off PINCONNECTEMPTY */
  ldg_row_dec #(
      .WORDS(LANES),
      .WORD_BITS(STORED_WORD_BITS),
      .SIDEBAND_BITS(SIDEBAND_BITS)
  ) u_dec (
      .i_code         (ram_rd_code_r),
      .o_words        (dec_words),
      .o_sideband     (dec_sideband),
      .o_word_fail    (dec_word_fail),
      .o_sideband_fail(dec_sideband_fail),
      .o_corrected    (dec_corrected),
      .o_fail         ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Split the toggle copies from the data
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      dec_data[lane] = dec_words[lane].data;
      dec_word_toggle[lane] = dec_words[lane].toggle;
    end
  end

  // User side
  ldg_vc_rx_read #(
      .LANES(LANES),
      .VCS(VCS),
      .REGION_ROWS(REGION_ROWS),
      .COUNT_BITS(CREDIT_BITS),
      .VC_INDEX_BITS(VC_INDEX_BITS),
      .RAM_ADDR_BITS(RAM_ADDR_BITS),
      .ROW_BYTES_BITS(ROW_BYTES_BITS)
  ) u_read (
      .i_clk              (i_user_clk),
      .i_rst_n            (i_user_rst_n),
      .i_open             (user_open),
      .i_up               (user_up),
      .i_rebase           (user_rebase),
      .i_rebase_start     (user_rebase_start),
      .i_link_down        (user_link_down),
      .i_visible          (user_visible),
      .o_retired          (user_retired),
      .o_ends_taken       (ends_taken),
      .o_ends_valid       (user_ends_valid),
      .i_offer_taken      (user_offer_taken),
      .o_ends_pending     (user_ends_pending),
      .o_ram_rd_en        (ram_rd_en),
      .o_ram_rd_addr      (ram_rd_addr),
      .o_ram_rd_capture   (ram_rd_capture),
      .i_dec_words        (dec_data),
      .i_dec_last         (dec_sideband.last),
      .i_dec_bytes        (dec_sideband.bytes),
      .i_dec_error        (dec_sideband.error),
      .i_dec_toggle       (dec_sideband.toggle),
      .i_dec_word_toggle  (dec_word_toggle),
      .i_dec_corrected    (dec_corrected),
      .i_dec_word_fail    (dec_word_fail),
      .i_dec_sideband_fail(dec_sideband_fail),
      .o_rx_tvalid        (o_rx_tvalid),
      .i_rx_tready        (i_rx_tready),
      .o_rx_tdata         (o_rx_tdata),
      .o_rx_tkeep         (o_rx_tkeep),
      .o_rx_tlast         (o_rx_tlast),
      .o_rx_tuser         (o_rx_tuser),
      .o_edac_correct     (o_edac_correct),
      .o_edac_fail        (o_edac_fail)
  );

  // Note an open session that a reset of the user domain may cut
  always_ff @(posedge i_link_clk) begin
    if (!i_link_rst_n) begin
      link_seen_r <= 1'b0;
    end else if (link_settle_start) begin
      link_seen_r <= 1'b0;
    end else if (link_open) begin
      link_seen_r <= 1'b1;
    end
  end

  // Cross the offer of the held count and its taken flag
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
      .o_data (ends_valid)
  );

  ldg_sync #(
      .WIDTH(1),
      .STAGES(2),
      .RESET_VALUE(1'b1)
  ) u_offer_taken_sync (
      .i_clk  (i_user_clk),
      .i_rst_n(i_user_rst_n),
      .i_data (offer_taken_r),
      .o_data (user_offer_taken)
  );

  // Take an offered count once
  // The flag is set at the settle start that takes the offer and dropped
  // when the offer is seen withdrawn. A reset of this domain keeps it, and at
  // power-up the user side, reset too, withdraws its offer.
  always_ff @(posedge i_link_clk) begin
    if (!ends_valid) begin
      offer_taken_r <= 1'b0;
    end else if (link_settle_start) begin
      offer_taken_r <= 1'b1;
    end
  end

  // Count the packets emptied by a reset
  // Packets stored minus packet ends taken at the port or ended at an
  // uncorrectable row, per VC, plus each packet stored while the VC is being
  // emptied. The user side offers its count from its re-base until the port
  // opens, which is after the settle start, and vouches for it after a
  // link-domain reset. After a user-domain reset this side does, having been
  // open since the last settle start. An offer already taken stands for no
  // ends, because no port opened since.
  // The difference falls below zero only where an uncorrectable row and the
  // receiver's own error end both closed a packet and the user side could
  // not see the error end, which then stands for no packet at all.
  assign use_taken = !(ends_valid && offer_taken_r);

  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      ends_lost[v]   = ends_emptied[v] - (use_taken ? ends_taken[v] : '0);
      drops_found[v] = ends_lost[v][CREDIT_BITS-1] ? '0 : ends_lost[v];
    end
  end

  // Note that the link side has settled since this domain's reset
  always_ff @(posedge i_link_clk) begin
    if (!i_link_rst_n) begin
      settled_r <= 1'b0;
    end else if (link_settle_start) begin
      settled_r <= 1'b1;
    end
  end

  // Make the counts one per cycle and VC
  // Counts not yet made are kept through a reset of this domain and made
  // after its settle start, with those of that reset, because the counters
  // clear in between. At power-up they are unknown until the first settle
  // start, which clears them because the user side, reset too, vouches for
  // no count. A settle start after a reset of this domain with no count to
  // vouch for is that case, or one where the resets of both domains overlapped.
  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      drop_made[v] = i_link_rst_n && settled_r && (drops_left_r[v] != '0);
    end
  end

  always_ff @(posedge i_link_clk) begin
    for (int v = 0; v < VCS; v++) begin
      if (link_settle_start && !settled_r && !(ends_valid || link_seen_r)) begin
        drops_left_r[v] <= '0;
      end else begin
        drops_left_r[v] <= drops_left_r[v] - count_t'(drop_made[v]) +
            count_t'(emptied_packet[v]) +
            ((link_settle_start && (ends_valid || link_seen_r)) ? drops_found[v] : '0);
      end
    end
  end

  assign o_drop_rx_reset = drop_made;

`ifndef SYNTHESIS
  // Rows and frames name existing VCs
  a_wr_vc_range :
  assert property (@(posedge i_link_clk) disable iff (!i_link_rst_n)
      i_wr_valid |-> 32'(i_wr_vc) < VCS)
  else $error("write to VC %0d past the last VC", i_wr_vc);

  a_frame_vc_range :
  assert property (@(posedge i_link_clk) disable iff (!i_link_rst_n)
      (i_commit || i_rewind) |-> 32'(i_frame_vc) < VCS)
  else $error("frame end for VC %0d past the last VC", i_frame_vc);

  a_free_vc_range :
  assert property (@(posedge i_link_clk) disable iff (!i_link_rst_n)
      i_free_valid |-> 32'(i_free_vc) < VCS)
  else $error("free for VC %0d past the last VC", i_free_vc);

  for (genvar v = 0; v < VCS; v++) begin : g_drop_check
    // Never more packets lost than the region holds
    a_drops_bound :
    assert property (@(posedge i_link_clk) disable iff (!i_link_rst_n)
        link_settle_start && (ends_valid || link_seen_r) |->
        (ends_lost[v] + count_t'(REGION_ROWS)) <= count_t'(2 * REGION_ROWS + 8))
    else $error("VC %0d lost %0d packet ends against the region", v, ends_lost[v]);

    // Held count stays put around the cycle that takes it
    a_ends_taken_stable :
    assert property (@(posedge i_link_clk) disable iff (!i_link_rst_n)
        link_settle_start && (ends_valid || link_seen_r) && use_taken |->
        $stable(ends_taken[v]) ##1 $stable(ends_taken[v]))
    else $error("VC %0d held count changed as the link side took it", v);

    // The count left never wraps, even with the counts of two resets
    a_drops_left_bound :
    assert property (@(posedge i_link_clk) disable iff (!i_link_rst_n || !settled_r)
        drops_left_r[v] <= count_t'(2 * REGION_ROWS + 16))
    else $error("VC %0d has %0d reset drops left to count", v, drops_left_r[v]);
  end

  // Row byte counts within a row
  a_wr_bytes_range :
  assert property (@(posedge i_link_clk) disable iff (!i_link_rst_n)
      i_wr_valid |-> 32'(i_wr_bytes) <= LANES * BYTES_PER_WORD)
  else $error("row of %0d bytes", i_wr_bytes);
`endif

endmodule
