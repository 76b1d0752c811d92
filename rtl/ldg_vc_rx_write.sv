// Receive VC buffer, link side

module ldg_vc_rx_write
  import ldg_pkg::*;
#(
    parameter int LANES = 4,
    parameter int VCS = 4,
    parameter int REGION_ROWS = 256,
    parameter int COUNT_BITS = CREDIT_BITS,
    parameter int VC_INDEX_BITS = (VCS > 1) ? $clog2(VCS) : 1,
    parameter int RAM_ADDR_BITS = $clog2(VCS * REGION_ROWS),
    parameter int ROW_BYTES_BITS = $clog2(LANES * BYTES_PER_WORD + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Session
    input  logic i_open,
    input  logic i_flush,
    input  logic i_flush_settled,
    input  logic i_release,
    input  logic i_user_back,
    output logic o_flush_done,
    output logic o_rebase_done,

    // Rows from the retry layer
    input logic                      i_link_reset,
    input logic                      i_wr_valid,
    input logic [ VC_INDEX_BITS-1:0] i_wr_vc,
    input logic                      i_wr_last,
    input logic [ROW_BYTES_BITS-1:0] i_wr_bytes,
    input logic                      i_commit,
    input logic                      i_rewind,
    input logic [ VC_INDEX_BITS-1:0] i_frame_vc,
    input logic                      i_free_valid,
    input logic [ VC_INDEX_BITS-1:0] i_free_vc,
    input logic [               5:0] i_free_rows,

    // Credit and crossing counts
    input  logic [VCS-1:0][COUNT_BITS-1:0] i_retired,
    output logic [VCS-1:0][COUNT_BITS-1:0] o_visible,
    output logic [VCS-1:0]                 o_visible_clear,
    output logic [VCS-1:0][COUNT_BITS-1:0] o_credit_limit,
    output logic [VCS-1:0]                 o_emptied,

    // Packets emptied at a re-base, counted at the settle start
    input  logic                           i_settle_start,
    output logic [VCS-1:0][COUNT_BITS-1:0] o_ends_emptied,
    output logic [VCS-1:0]                 o_emptied_packet,

    // RAM write address and row toggle
    output logic [RAM_ADDR_BITS-1:0] o_ram_wr_addr,
    output logic                     o_ram_wr_toggle
);

  localparam int ROW_BITS = $clog2(REGION_ROWS);
  localparam logic [ROW_BITS-1:0] LAST_ROW = ROW_BITS'(REGION_ROWS - 1);
  localparam logic [COUNT_BITS-1:0] REGION_COUNT = COUNT_BITS'(REGION_ROWS);
  localparam logic [COUNT_BITS-1:0] INITIAL_LIMIT = COUNT_BITS'(REGION_ROWS - 1);
  localparam int SIGN_BIT = COUNT_BITS - 1;

  typedef logic [COUNT_BITS-1:0] count_t;
  typedef logic [ROW_BITS-1:0] row_t;

  // Write pointers, tentative and committed
  count_t [VCS-1:0] tentative_r;
  row_t [VCS-1:0] tentative_local_r;
  logic [VCS-1:0] tentative_toggle_r;
  count_t [VCS-1:0] committed_r;
  row_t [VCS-1:0] committed_local_r;
  logic [VCS-1:0] committed_toggle_r;
  logic [VCS-1:0] tentative_end_r;
  logic [VCS-1:0] tentative_own_r;
  logic own_end_row;

  // Packets stored since the last re-base of each VC
  count_t [VCS-1:0] ends_committed_r;
  count_t [VCS-1:0] ends_committed_nxt;
  logic [VCS-1:0] stored_open_r;
  logic [VCS-1:0] stored_open_nxt;
  logic [VCS-1:0] stored_far_end;
  logic [VCS-1:0] cut_here;
  count_t [VCS-1:0] ends_emptied_r;

  // Visibility and credit
  count_t [VCS-1:0] visible_r;
  logic [VCS-1:0] live_r;
  logic [VCS-1:0] visible_clear;
  logic [VCS-1:0] visible_clear_r;
  logic [VCS-1:0] emptying_r;
  count_t [VCS-1:0] credit_base_r;
  count_t [VCS-1:0] discarded_r;
  count_t [VCS-1:0] freed;
  count_t [VCS-1:0] credit_count;
  count_t [VCS-1:0] limit_r;
  logic [VCS-1:0] packet_open_r;
  logic [VCS-1:0] packet_open_nxt;

  // Per-VC events
  logic [VCS-1:0] write_here;
  logic [VCS-1:0] commit_here;
  logic [VCS-1:0] rewind_here;
  logic [VCS-1:0] free_here;
  logic [VCS-1:0] zero_here;
  logic [VCS-1:0] frame_idle;
  count_t [VCS-1:0] tentative_nxt;
  row_t [VCS-1:0] tentative_local_nxt;
  logic [VCS-1:0] tentative_toggle_nxt;
  logic fold;

  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      write_here[v] = i_wr_valid && (i_wr_vc == VC_INDEX_BITS'(v));
      commit_here[v] = i_commit && (i_frame_vc == VC_INDEX_BITS'(v));
      rewind_here[v] = i_rewind && (i_frame_vc == VC_INDEX_BITS'(v));
      free_here[v] = i_free_valid && (i_free_vc == VC_INDEX_BITS'(v));
      frame_idle[v] = (tentative_r[v] == committed_r[v]) && !write_here[v] &&
          !commit_here[v] && !rewind_here[v];
    end
  end

  // Write the row at the tentative address
  assign o_ram_wr_addr = RAM_ADDR_BITS'(i_wr_vc * REGION_ROWS) +
      RAM_ADDR_BITS'(tentative_local_r[i_wr_vc]);
  assign o_ram_wr_toggle = tentative_toggle_r[i_wr_vc];

  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      tentative_nxt[v] = tentative_r[v];
      tentative_local_nxt[v] = tentative_local_r[v];
      tentative_toggle_nxt[v] = tentative_toggle_r[v];
      if (write_here[v]) begin
        tentative_nxt[v] = tentative_r[v] + 1'b1;
        tentative_local_nxt[v] = (tentative_local_r[v] == LAST_ROW) ? '0 :
            tentative_local_r[v] + 1'b1;
        tentative_toggle_nxt[v] = tentative_toggle_r[v] ^ i_wr_last;
      end
    end
  end

  // Commit or rewind at the end of each frame
  // A write in the same cycle belongs to the frame being closed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tentative_r <= '0;
      tentative_local_r <= '0;
      tentative_toggle_r <= '0;
      committed_r <= '0;
      committed_local_r <= '0;
      committed_toggle_r <= '0;
    end else begin
      for (int v = 0; v < VCS; v++) begin
        if (zero_here[v]) begin
          tentative_r[v] <= '0;
          tentative_local_r[v] <= '0;
          tentative_toggle_r[v] <= 1'b0;
          committed_r[v] <= '0;
          committed_local_r[v] <= '0;
          committed_toggle_r[v] <= 1'b0;
        end else if (rewind_here[v]) begin
          tentative_r[v] <= committed_r[v];
          tentative_local_r[v] <= committed_local_r[v];
          tentative_toggle_r[v] <= committed_toggle_r[v];
        end else begin
          tentative_r[v] <= tentative_nxt[v];
          tentative_local_r[v] <= tentative_local_nxt[v];
          tentative_toggle_r[v] <= tentative_toggle_nxt[v];
          if (commit_here[v]) begin
            committed_r[v] <= tentative_nxt[v];
            committed_local_r[v] <= tentative_local_nxt[v];
            committed_toggle_r[v] <= tentative_toggle_nxt[v];
          end
        end
      end
    end
  end

  // Note a packet end among the rows of the frame being written
  // A last row with no bytes is an error end that the receiver wrote itself,
  // and the receiver has counted its packet in DROP_RX_RESET already.
  assign own_end_row = i_wr_last && (i_wr_bytes == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tentative_end_r <= '0;
      tentative_own_r <= '0;
    end else begin
      for (int v = 0; v < VCS; v++) begin
        if (zero_here[v] || rewind_here[v] || commit_here[v]) begin
          tentative_end_r[v] <= 1'b0;
          tentative_own_r[v] <= 1'b0;
        end else if (write_here[v] && i_wr_last) begin
          tentative_end_r[v] <= 1'b1;
          tentative_own_r[v] <= own_end_row;
        end
      end
    end
  end

  // Count packets stored, ended or still open
  // A packet counts from its first committed row until its end commits, and
  // a packet that the receiver's own error end closes does not count at all.
  // The counts are kept through this domain's reset, because they are what
  // that reset empties. They move into the emptied count where the VC is cut,
  // at the release after a reset of this domain or at the fold after a reset
  // of the user domain. The packet open at the fold counts later, when its
  // end or the zeroing of the VC shows whether the receiver counted it.
  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      ends_committed_nxt[v] = ends_committed_r[v];
      stored_open_nxt[v] = stored_open_r[v];
      stored_far_end[v] = 1'b0;
      if (i_rst_n && commit_here[v]) begin
        if (tentative_end_r[v] || (write_here[v] && i_wr_last)) begin
          stored_far_end[v] = !(tentative_own_r[v] || (write_here[v] && own_end_row));
          ends_committed_nxt[v] = ends_committed_r[v] + count_t'(stored_far_end[v]);
          stored_open_nxt[v] = 1'b0;
        end else if (tentative_nxt[v] != committed_r[v]) begin
          stored_open_nxt[v] = 1'b1;
        end
      end
      cut_here[v] = fold || (i_release && !emptying_r[v]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int v = 0; v < VCS; v++) begin
      if (cut_here[v] || emptying_r[v]) begin
        ends_committed_r[v] <= '0;
      end else begin
        ends_committed_r[v] <= ends_committed_nxt[v];
      end
      if (zero_here[v] || (i_release && !emptying_r[v])) begin
        stored_open_r[v] <= 1'b0;
      end else begin
        stored_open_r[v] <= stored_open_nxt[v];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int v = 0; v < VCS; v++) begin
      if (i_settle_start) begin
        ends_emptied_r[v] <= '0;
      end else if (fold) begin
        ends_emptied_r[v] <= ends_emptied_r[v] + ends_committed_nxt[v];
      end else if (i_release && !emptying_r[v]) begin
        ends_emptied_r[v] <= ends_emptied_r[v] + ends_committed_nxt[v] +
            count_t'(stored_open_nxt[v]);
      end
    end
  end

  assign o_ends_emptied = ends_emptied_r;

  // Count each packet emptied while the VC is being emptied
  // One ended by the far end counts as its end commits, and one still open
  // counts when the VC is zeroed.
  assign o_emptied_packet = (emptying_r & stored_far_end) | (zero_here & stored_open_r);

  // Empty each VC after a reset of the user domain
  // A VC is zeroed between frames once the user side is back, so rows that
  // arrive while the user domain is in reset are freed as they commit.
  assign fold = i_flush_settled && !(&emptying_r);

  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      zero_here[v] = emptying_r[v] && i_user_back && frame_idle[v];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      emptying_r <= '0;
      live_r <= '0;
    end else begin
      for (int v = 0; v < VCS; v++) begin
        if (fold) begin
          emptying_r[v] <= 1'b1;
          live_r[v] <= 1'b0;
        end else if (visible_clear[v]) begin
          emptying_r[v] <= 1'b0;
          live_r[v] <= 1'b1;
        end else if (i_flush) begin
          live_r[v] <= 1'b0;
        end
      end
    end
  end

  assign o_emptied = zero_here;
  assign o_rebase_done = &live_r;
  assign o_flush_done = &emptying_r;

  // Chase the committed pointer by at most one row per cycle
  // The count is cleared only when the user side is known to be closed, never
  // by this domain's reset.
  assign visible_clear = zero_here | (i_release ? ~emptying_r : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      visible_clear_r <= '0;
    end else begin
      visible_clear_r <= visible_clear;
    end
  end

  assign o_visible_clear = visible_clear_r;

  always_ff @(posedge i_clk) begin
    for (int v = 0; v < VCS; v++) begin
      if (visible_clear[v]) begin
        visible_r[v] <= '0;
      end else if (i_rst_n && live_r[v] && (visible_r[v] != committed_r[v])) begin
        visible_r[v] <= visible_r[v] + 1'b1;
      end
    end
  end

  assign o_visible = visible_r;

  // Track freed rows
  // Rows read by the user side count through its crossed count while the
  // session is up. Otherwise this side keeps its own count, which frees every
  // committed row while the user domain is being emptied.
  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      freed[v] = (!emptying_r[v] && (i_open || i_flush)) ? i_retired[v] : discarded_r[v];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discarded_r <= '0;
    end else begin
      for (int v = 0; v < VCS; v++) begin
        if (zero_here[v]) begin
          discarded_r[v] <= '0;
        end else if (fold || emptying_r[v]) begin
          discarded_r[v] <= commit_here[v] ? tentative_nxt[v] : committed_r[v];
        end
      end
    end
  end

  // Note a packet left open by the commits, as the retry receiver does
  // The receiver ends such a packet with an error end row after a link reset.
  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      packet_open_nxt[v] = packet_open_r[v];
      if (commit_here[v] && (tentative_nxt[v] != committed_r[v])) begin
        packet_open_nxt[v] = !(tentative_end_r[v] || (write_here[v] && i_wr_last));
      end
      if (zero_here[v]) begin
        packet_open_nxt[v] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      packet_open_r <= '0;
    end else begin
      packet_open_r <= packet_open_nxt;
    end
  end

  // Move the credit base
  // Every first frame pays one row more than it takes, for the error end row that its packet
  // may need. The row is freed when the far end's packet end commits, or when the VC is
  // zeroed with the packet open. An error end row of the receiver takes the row paid for by
  // the packet it closes, so it leaves the count alone. After a link reset nothing is paid
  // for, so the rows held and the error end rows still to come count against the new base.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credit_base_r <= {VCS{INITIAL_LIMIT}};
    end else begin
      for (int v = 0; v < VCS; v++) begin
        if (i_link_reset) begin
          credit_base_r[v] <= INITIAL_LIMIT - (commit_here[v] ? tentative_nxt[v] : committed_r[v]) -
              count_t'(packet_open_nxt[v]);
        end else begin
          credit_base_r[v] <= credit_base_r[v] +
              (free_here[v] ? count_t'(i_free_rows) : '0) +
              count_t'(stored_far_end[v]) +
              (zero_here[v] ? discarded_r[v] + count_t'(packet_open_r[v]) : '0);
        end
      end
    end
  end

  // Advertise the highest count since the last link reset
  // After a link reset the limit starts again from zero, which it keeps while the rows held
  // fill the region.
  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      logic [COUNT_BITS-1:0] ahead;
      credit_count[v] = credit_base_r[v] + freed[v];
      ahead = credit_count[v] - limit_r[v];
      o_credit_limit[v] = (ahead != '0 && !ahead[SIGN_BIT]) ? credit_count[v] : limit_r[v];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_r <= {VCS{INITIAL_LIMIT}};
    end else begin
      limit_r <= i_link_reset ? '0 : o_credit_limit;
    end
  end

`ifndef SYNTHESIS
  for (genvar v = 0; v < VCS; v++) begin : g_check
    // Credit keeps every write, and the error end row of an open packet, inside the region
    a_region_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_open)
        (tentative_r[v] - freed[v] + count_t'(packet_open_r[v])) <= REGION_COUNT)
    else $error("receive region %0d overfilled", v);

    // The count never falls between link resets, so the limit is the count
    a_count_rises :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_open)
        !i_link_reset && !$past(i_link_reset) |-> o_credit_limit[v] == credit_count[v])
    else $error("credit count of VC %0d fell below its limit", v);

    // The visible count never passes the committed one
    a_visible_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !live_r[v])
        (committed_r[v] - visible_r[v]) <= REGION_COUNT)
    else $error("visible count of VC %0d ahead of its commits", v);
  end

  // Commit and rewind are exclusive
  a_commit_or_rewind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_commit && i_rewind))
  else $error("commit and rewind in the same cycle");
`endif

endmodule
