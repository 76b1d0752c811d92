// Transmit VC buffer, link side

module ldg_vc_tx_read
  import ldg_pkg::*;
#(
    parameter int LANES = 4,
    parameter int VCS = 4,
    parameter int REGION_ROWS = 64,
    parameter int COUNT_BITS = CREDIT_BITS,
    parameter int VC_INDEX_BITS = (VCS > 1) ? $clog2(VCS) : 1,
    parameter int RAM_ADDR_BITS = $clog2(VCS * REGION_ROWS),
    parameter int BYTE_INDEX_BITS = $clog2(LANES * BYTES_PER_WORD),
    parameter int ROW_BYTES_BITS = $clog2(LANES * BYTES_PER_WORD + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Session
    input  logic i_open,
    input  logic i_flush,
    input  logic i_flush_settled,
    input  logic i_release,
    input  logic i_settle_start,
    output logic o_flush_done,

    // User side state
    input  logic [VCS-1:0][ COUNT_BITS-1:0] i_written,
    input  logic [VCS-1:0][REGION_ROWS-1:0] i_last_flags,
    input  logic [VCS-1:0][ COUNT_BITS-1:0] i_ends_held,
    input  logic                            i_ends_valid,
    output logic                            o_offer_taken,
    input  logic [VCS-1:0][ COUNT_BITS-1:0] i_ends_unwritten,
    output logic [VCS-1:0][ COUNT_BITS-1:0] o_retired,

    // Framer
    input  logic                                           i_link_reset,
    input  logic [               5:0]                      i_frame_rows,
    output logic [           VCS-1:0]                      o_vc_ready,
    input  logic                                           i_rd_en,
    input  logic [ VC_INDEX_BITS-1:0]                      i_rd_vc,
    output logic                                           o_rd_last_ahead,
    output logic                                           o_rd_valid,
    output logic [         LANES-1:0][      WORD_BITS-1:0] o_rd_data,
    output logic                                           o_rd_last,
    output logic [ROW_BYTES_BITS-1:0]                      o_rd_bytes,
    output logic                                           o_rd_user_error,
    output logic                                           o_rd_corrected,
    output logic                                           o_rd_fail,
    output logic                                           o_rd_held_end,
    input  logic [           VCS-1:0][DROP_COUNT_BITS-1:0] i_ends_acked,
    output logic [           VCS-1:0]                      o_drop_event,

    // RAM read, decoded and registered, back two cycles after the address
    output logic                                      o_ram_rd_en,
    output logic [  RAM_ADDR_BITS-1:0]                o_ram_rd_addr,
    output logic                                      o_ram_rd_capture,
    input  logic [          LANES-1:0][WORD_BITS-1:0] i_dec_words,
    input  logic                                      i_dec_last,
    input  logic [BYTE_INDEX_BITS-1:0]                i_dec_bytes_m1,
    input  logic                                      i_dec_user,
    input  logic                                      i_dec_corrected,
    input  logic                                      i_dec_fail
);

  localparam int ROW_BITS = $clog2(REGION_ROWS);
  localparam logic [ROW_BITS-1:0] LAST_ROW = ROW_BITS'(REGION_ROWS - 1);

  typedef logic [COUNT_BITS-1:0] count_t;
  typedef logic [ROW_BITS-1:0] row_t;

  // Row in flight, with what is needed to rewind to it
  typedef struct packed {
    logic valid;
    logic cancel;
    logic cut;
    logic [VC_INDEX_BITS-1:0] vc;
    logic last;
    logic orphan_end;
    count_t count;
    row_t local_row;
    count_t packets;
  } flight_t;

  // Scanner over committed rows
  count_t [VCS-1:0] seen_r;
  row_t [VCS-1:0] seen_local_r;
  count_t [VCS-1:0] packets_seen_r;
  logic [VCS-1:0] scan_open_r;
  logic [VCS-1:0] scan_caught_up;

  // Read state
  count_t [VCS-1:0] issued_r;
  row_t [VCS-1:0] issue_local_r;
  count_t [VCS-1:0] packets_issued_r;
  logic [VCS-1:0] sending_r;
  logic [VCS-1:0] discarding_r;
  logic [VCS-1:0] orphan_r;
  logic orphans_marked_r;
  count_t [VCS-1:0] retired_r;
  count_t [VCS-1:0] ends_retired_r;
  logic [VCS-1:0] end_counted_r;
  count_t [VCS-1:0] drops_left_r;
  logic settled_r;
  logic ends_taken_r;
  logic take_ends;
  count_t [VCS-1:0] outstanding_r;
  logic link_seen_r;

  // Per-VC views
  count_t [VCS-1:0] unread;
  logic [VCS-1:0] head_valid;
  logic [VCS-1:0] head_last_flag;
  logic [VCS-1:0] head_orphan_end;
  logic [VCS-1:0] head_last;
  logic [VCS-1:0] in_flight;
  logic [VCS-1:0] issue_here;
  logic [VCS-1:0] rewind_here;
  logic [VCS-1:0] discard_step;
  logic [VCS-1:0] return_here;
  logic [VCS-1:0] reset_drop;
  logic [VCS-1:0] orphan_drop;
  logic [VCS-1:0] held_drop;
  logic [VCS-1:0] held_return;
  logic [VCS-1:0] cut_return;
  logic active;
  logic mark_orphans;

  // Pipeline
  flight_t s1_r;
  flight_t s2_r;
  flight_t s1_nxt;
  logic rewind;

  assign active = i_open || i_flush;

  // Look at the head row of every VC
  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      unread[v] = seen_r[v] - issued_r[v];
      head_valid[v] = (unread[v] != '0);
      head_last_flag[v] = i_last_flags[v][issue_local_r[v]];
      head_orphan_end[v] = orphan_r[v] && (unread[v] == count_t'(1));
      head_last[v] = head_last_flag[v] || head_orphan_end[v];
      scan_caught_up[v] = (seen_r[v] == i_written[v]);
    end
  end

  // Find rows of each VC in flight
  assign rewind = s2_r.valid && !s2_r.cancel && i_dec_fail;

  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      issue_here[v] = i_rd_en && (i_rd_vc == VC_INDEX_BITS'(v));
      rewind_here[v] = rewind && (s2_r.vc == VC_INDEX_BITS'(v));
      return_here[v] = s2_r.valid && !s2_r.cancel && (s2_r.vc == VC_INDEX_BITS'(v));
      in_flight[v] = issue_here[v] || (s1_r.valid && (s1_r.vc == VC_INDEX_BITS'(v))) ||
          (s2_r.valid && (s2_r.vc == VC_INDEX_BITS'(v)));
      discard_step[v] = active && discarding_r[v] && head_valid[v] && !in_flight[v];
    end
  end

  // Report readiness to the scheduler
  // A packet still open keeps its newest row back, so a reset of the user
  // domain always finds a row to end the packet on. Ready falls already in the
  // cycle of a failed row, so a frame picked then never starts on a VC that
  // is about to discard.
  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      o_vc_ready[v] = active && !discarding_r[v] && !rewind_here[v] &&
          ((unread[v] > count_t'(i_frame_rows)) || (packets_seen_r[v] != packets_issued_r[v]) ||
           (orphan_r[v] && head_valid[v]));
    end
  end

  assign o_rd_last_ahead = head_valid[i_rd_vc] && head_last[i_rd_vc];

  // Issue the read
  assign o_ram_rd_en = i_rd_en;
  assign o_ram_rd_addr = RAM_ADDR_BITS'(i_rd_vc * REGION_ROWS) +
      RAM_ADDR_BITS'(issue_local_r[i_rd_vc]);

  always_comb begin
    s1_nxt.valid = i_rd_en;
    s1_nxt.cancel = rewind && (i_rd_vc == s2_r.vc);
    s1_nxt.cut = i_link_reset;
    s1_nxt.vc = i_rd_vc;
    s1_nxt.last = head_last[i_rd_vc];
    s1_nxt.orphan_end = head_orphan_end[i_rd_vc];
    s1_nxt.count = issued_r[i_rd_vc];
    s1_nxt.local_row = issue_local_r[i_rd_vc];
    s1_nxt.packets = packets_issued_r[i_rd_vc] + count_t'(head_last_flag[i_rd_vc]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_release) begin
      s1_r.valid <= 1'b0;
      s2_r.valid <= 1'b0;
    end else begin
      s1_r.valid <= s1_nxt.valid;
      s2_r.valid <= s1_r.valid;
    end
  end

  // Drop rows of a failed VC that were issued after the failed row
  always_ff @(posedge i_clk) begin
    s1_r.cancel <= s1_nxt.cancel;
    s1_r.cut <= s1_nxt.cut || i_link_reset;
    s1_r.vc <= s1_nxt.vc;
    s1_r.last <= s1_nxt.last;
    s1_r.orphan_end <= s1_nxt.orphan_end;
    s1_r.count <= s1_nxt.count;
    s1_r.local_row <= s1_nxt.local_row;
    s1_r.packets <= s1_nxt.packets;
    s2_r.cancel <= s1_r.cancel || (rewind && (s1_r.vc == s2_r.vc));
    s2_r.cut <= s1_r.cut || i_link_reset;
    s2_r.vc <= s1_r.vc;
    s2_r.last <= s1_r.last;
    s2_r.orphan_end <= s1_r.orphan_end;
    s2_r.count <= s1_r.count;
    s2_r.local_row <= s1_r.local_row;
    s2_r.packets <= s1_r.packets;
  end

  assign o_ram_rd_capture = s1_r.valid;

  // Return the row as it leaves the decoder
  assign o_rd_valid = s2_r.valid;
  assign o_rd_data = i_dec_words;
  assign o_rd_last = s2_r.last;
  assign o_rd_bytes = ROW_BYTES_BITS'(i_dec_bytes_m1) + 1'b1;
  assign o_rd_user_error = (i_dec_user && s2_r.last) || s2_r.orphan_end;
  assign o_rd_fail = s2_r.valid && !s2_r.cancel && i_dec_fail;
  assign o_rd_corrected = s2_r.valid && !s2_r.cancel && i_dec_corrected && !i_dec_fail;
  assign o_rd_held_end = s2_r.last && !s2_r.orphan_end;

  // Scan committed rows for packet ends
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_release) begin
      seen_r <= '0;
      seen_local_r <= '0;
      packets_seen_r <= '0;
      scan_open_r <= '0;
    end else if (active) begin
      for (int v = 0; v < VCS; v++) begin
        if (!scan_caught_up[v]) begin
          seen_r[v] <= seen_r[v] + 1'b1;
          seen_local_r[v] <= (seen_local_r[v] == LAST_ROW) ? '0 : seen_local_r[v] + 1'b1;
          packets_seen_r[v] <= packets_seen_r[v] + count_t'(i_last_flags[v][seen_local_r[v]]);
          scan_open_r[v] <= !i_last_flags[v][seen_local_r[v]];
        end
      end
    end
  end

  // Mark packets cut by a reset of the user domain
  assign mark_orphans = i_flush_settled && !orphans_marked_r && (&scan_caught_up);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_release) begin
      orphans_marked_r <= 1'b0;
    end else if (mark_orphans) begin
      orphans_marked_r <= 1'b1;
    end
  end

  // Move the read state of each VC
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_release) begin
      issued_r <= '0;
      issue_local_r <= '0;
      packets_issued_r <= '0;
      sending_r <= '0;
      discarding_r <= '0;
      orphan_r <= '0;
    end else begin
      for (int v = 0; v < VCS; v++) begin
        if (rewind_here[v]) begin
          issued_r[v] <= s2_r.count + 1'b1;
          issue_local_r[v] <= (s2_r.local_row == LAST_ROW) ? '0 : s2_r.local_row + 1'b1;
          packets_issued_r[v] <= s2_r.packets;
          sending_r[v] <= 1'b0;
          discarding_r[v] <= !s2_r.last;
        end else if (issue_here[v] || discard_step[v]) begin
          issued_r[v] <= issued_r[v] + 1'b1;
          issue_local_r[v] <= (issue_local_r[v] == LAST_ROW) ? '0 : issue_local_r[v] + 1'b1;
          packets_issued_r[v] <= packets_issued_r[v] + count_t'(head_last_flag[v]);
          if (issue_here[v]) begin
            sending_r[v] <= !head_last[v] && !i_link_reset;
            discarding_r[v] <= !head_last[v] && i_link_reset;
          end else if (head_last[v]) begin
            discarding_r[v] <= 1'b0;
          end
        end else if (i_link_reset && sending_r[v]) begin
          sending_r[v] <= 1'b0;
          discarding_r[v] <= 1'b1;
        end else if (discarding_r[v] && orphans_marked_r && !head_valid[v] && !in_flight[v]) begin
          // Nothing more will be written, and the frame already ended in error
          discarding_r[v] <= 1'b0;
        end

        if (mark_orphans) begin
          orphan_r[v] <= scan_open_r[v] && head_valid[v] && !discarding_r[v];
        end else if ((return_here[v] && s2_r.orphan_end) ||
                     (discard_step[v] && head_orphan_end[v])) begin
          orphan_r[v] <= 1'b0;
        end
      end
    end
  end

  // Count drops
  // Packets lost to a reset of this domain are counted one per cycle from
  // drops_left_r, in cycles with no other drop on the VC. They wait while the
  // domain is in reset and until it settles again, because the counters
  // clear in that time.
  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      reset_drop[v] = i_link_reset && !rewind_here[v] &&
          (issue_here[v] ? !head_last[v] : sending_r[v]);
      orphan_drop[v] = mark_orphans && scan_open_r[v] && !discarding_r[v];
      held_drop[v] = i_rst_n && settled_r && (drops_left_r[v] != '0) && !reset_drop[v] &&
          !orphan_drop[v];
    end
  end

  assign o_drop_event = reset_drop | orphan_drop | held_drop;

  // Find packet ends that leave for the framer
  // An end returned after a link-reset pulse is counted by the retry layer
  // with the rows it abandoned, and retires here at once. Every other end
  // waits in the retry layer until its frame is acknowledged.
  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      held_return[v] = return_here[v] && s2_r.last && !s2_r.orphan_end;
      cut_return[v]  = held_return[v] && (s2_r.cut || i_link_reset);
    end
  end

  // Count ends sent and not yet acknowledged
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      for (int v = 0; v < VCS; v++) begin
        outstanding_r[v] <= outstanding_r[v] + count_t'(held_return[v] && !cut_return[v]) -
            count_t'(i_ends_acked[v]);
      end
    end
  end

  // Count packet ends retired
  // An end retires when its frame is acknowledged, when the retry layer counts
  // it at a link-reset pulse, or when it is discarded after a failed row,
  // whose packet ended with EEP. Kept through this domain's reset and
  // compared at the settle start with the ends the user side held when it
  // re-based. A packet counted by a link-reset pulse is retired then, not
  // again when the discard reaches its end. The ends still unacknowledged at
  // a settle start after a user-domain reset belong to the packets sent
  // before it and are carried as a debt, so that their late ACKs retire none
  // of the packets held after it. An ACK in the settle cycle pays its part of
  // the debt at once.
  always_ff @(posedge i_clk) begin
    if (i_settle_start) begin
      for (int v = 0; v < VCS; v++) begin
        ends_retired_r[v] <= count_t'(i_ends_acked[v]) - outstanding_r[v];
      end
    end else if (i_rst_n) begin
      for (int v = 0; v < VCS; v++) begin
        ends_retired_r[v] <= ends_retired_r[v] + count_t'(i_ends_acked[v]) +
            count_t'(cut_return[v]) +
            count_t'(discard_step[v] && head_last_flag[v] && !end_counted_r[v]) +
            count_t'(reset_drop[v]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_counted_r <= '0;
    end else begin
      for (int v = 0; v < VCS; v++) begin
        if (reset_drop[v]) begin
          end_counted_r[v] <= 1'b1;
        end else if (!discarding_r[v] || (discard_step[v] && head_last_flag[v])) begin
          end_counted_r[v] <= 1'b0;
        end
      end
    end
  end

  // Note an open session that a reset of the user domain may cut
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_seen_r <= 1'b0;
    end else if (i_settle_start) begin
      link_seen_r <= 1'b0;
    end else if (i_open) begin
      link_seen_r <= 1'b1;
    end
  end

  // Note that the link side has settled since this domain's reset
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_r <= 1'b0;
    end else if (i_settle_start) begin
      settled_r <= 1'b1;
    end
  end

  // Take the ends held at a re-base once
  // The user side offers its ends from the last re-base of an open session
  // until the ports open again, so a second reset of this domain before then
  // would find the same ends again. The offer arrives through a
  // synchronizer, and the taken flag is dropped only when the offer is seen
  // withdrawn, after which the user side may raise the next one. Neither is
  // reset by this domain's reset. At power-up the user side, reset too,
  // withdraws its offer, which clears the flag.
  assign take_ends = i_settle_start && i_ends_valid && !ends_taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_ends_valid) begin
      ends_taken_r <= 1'b0;
    end else if (i_settle_start) begin
      ends_taken_r <= 1'b1;
    end
  end

  assign o_offer_taken = ends_taken_r;

  // Load the packets lost to a reset
  // After a reset of this domain, every packet held and not retired, at the
  // settle start. After a reset of the user domain, the packets that had no
  // row written and the packet cut in the buffer, when the orphans are
  // marked, so that none waits for the flush to send the EEP frames.
  // Counts not yet made are kept through a reset of this domain and made
  // after it with those of that reset. At power-up they are unknown until
  // the first settle start, which clears them because the user side, reset
  // too, has no ends to give. A settle start without ends after a reset of
  // this domain is that case, or one where the resets of both domains
  // overlapped.
  always_ff @(posedge i_clk) begin
    for (int v = 0; v < VCS; v++) begin
      if (i_settle_start && !settled_r && !i_ends_valid) begin
        drops_left_r[v] <= '0;
      end else begin
        drops_left_r[v] <= drops_left_r[v] - count_t'(held_drop[v]) +
            (take_ends ? (i_ends_held[v] - ends_retired_r[v]) : '0) +
            ((mark_orphans && !i_ends_valid && link_seen_r) ? i_ends_unwritten[v] : '0);
      end
    end
  end

  // Count retired rows, returned or discarded
  // Cleared only at release, never by this domain's reset, so the user side
  // never sees the count move while it is writing.
  always_ff @(posedge i_clk) begin
    if (i_release) begin
      retired_r <= '0;
    end else if (i_rst_n) begin
      for (int v = 0; v < VCS; v++) begin
        retired_r[v] <= retired_r[v] + count_t'(return_here[v] || discard_step[v]);
      end
    end
  end

  assign o_retired = retired_r;

  // Finish the flush once every row has gone
  always_comb begin
    o_flush_done = orphans_marked_r && !s1_r.valid && !s2_r.valid;
    for (int v = 0; v < VCS; v++) begin
      if (retired_r[v] != seen_r[v] || orphan_r[v] || discarding_r[v]) begin
        o_flush_done = 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  // Reads only of rows that exist, on a VC that is not discarding
  a_read_exists :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_en |-> active && head_valid[i_rd_vc] && !discarding_r[i_rd_vc])
  else $error("read of VC %0d with no row to read", i_rd_vc);

  // Never two retirements of one VC in a cycle
  a_one_retire :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (return_here & discard_step) == '0)
  else $error("row returned and discarded in the same cycle");

  // Stored last flag matches the flop copy
  a_last_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      s2_r.valid && !i_dec_fail && !s2_r.orphan_end |-> i_dec_last == s2_r.last)
  else $error("stored last flag differs from its flop copy");

  for (genvar v = 0; v < VCS; v++) begin : g_check
    // Reads never pass the committed rows
    a_unread_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !active)
        unread[v] <= count_t'(REGION_ROWS))
    else $error("VC %0d read past its committed rows", v);

    // Ends wait for acknowledgment only within the retry window
    a_outstanding_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        outstanding_r[v] <= count_t'(RETRY_SLOTS))
    else $error("VC %0d has %0d ends sent and unacknowledged", v, outstanding_r[v]);

    // Held ends stay put around the cycle that takes them
    a_ends_held_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        take_ends |-> $stable(i_ends_held[v]) ##1 $stable(i_ends_held[v]))
    else $error("VC %0d held ends changed as the link side took them", v);

    // Packets with no row written stay put around the cycle that takes them
    a_ends_unwritten_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        mark_orphans && !i_ends_valid && link_seen_r |->
        $stable(i_ends_unwritten[v]) ##1 $stable(i_ends_unwritten[v]))
    else $error("VC %0d unwritten ends changed as the link side took them", v);

    // Never more ends retired than held
    a_drops_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        take_ends |->
        (i_ends_held[v] - ends_retired_r[v]) <= count_t'(REGION_ROWS + 2 * RETRY_SLOTS + 4))
    else $error("VC %0d retired %0d more ends than it held", v, ends_retired_r[v] - i_ends_held[v]);

    // Retired rows never pass the rows read
    a_retired_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !active)
        (issued_r[v] - retired_r[v]) <= count_t'(3))
    else $error("VC %0d retired rows it has not read", v);
  end
`endif

endmodule
