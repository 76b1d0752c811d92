// Receive VC buffer, user side

module ldg_vc_rx_read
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
    input logic i_open,
    input logic i_up,
    input logic i_rebase,
    input logic i_rebase_start,
    input logic i_link_down,

    // Crossing counts and state read by the link side
    input  logic [VCS-1:0][COUNT_BITS-1:0] i_visible,
    output logic [VCS-1:0][COUNT_BITS-1:0] o_retired,
    output logic [VCS-1:0][COUNT_BITS-1:0] o_ends_taken,
    output logic                           o_ends_valid,
    input  logic                           i_offer_taken,
    output logic                           o_ends_pending,

    // RAM read, its output registered and then decoded two cycles after the address
    output logic                                     o_ram_rd_en,
    output logic [ RAM_ADDR_BITS-1:0]                o_ram_rd_addr,
    output logic                                     o_ram_rd_capture,
    input  logic [         LANES-1:0][WORD_BITS-1:0] i_dec_words,
    input  logic                                     i_dec_last,
    input  logic [ROW_BYTES_BITS-1:0]                i_dec_bytes,
    input  logic                                     i_dec_error,
    input  logic                                     i_dec_toggle,
    input  logic [         LANES-1:0]                i_dec_word_toggle,
    input  logic                                     i_dec_corrected,
    input  logic [         LANES-1:0]                i_dec_word_fail,
    input  logic                                     i_dec_sideband_fail,

    // AXI4-Stream receive ports
    output logic [VCS-1:0]                           o_rx_tvalid,
    input  logic [VCS-1:0]                           i_rx_tready,
    output logic [VCS-1:0][     LANES*WORD_BITS-1:0] o_rx_tdata,
    output logic [VCS-1:0][LANES*BYTES_PER_WORD-1:0] o_rx_tkeep,
    output logic [VCS-1:0]                           o_rx_tlast,
    output logic [VCS-1:0]                           o_rx_tuser,

    // Statistics
    output logic [1:0] o_edac_correct,
    output logic [1:0] o_edac_fail
);

  localparam int ROW_BITS = $clog2(REGION_ROWS);
  localparam int KEEP_BITS = LANES * BYTES_PER_WORD;
  localparam int FIFO_DEPTH_LOG2 = 2;
  localparam int FIFO_DEPTH = 2 ** FIFO_DEPTH_LOG2;
  localparam logic [ROW_BITS-1:0] LAST_ROW = ROW_BITS'(REGION_ROWS - 1);

  typedef logic [COUNT_BITS-1:0] count_t;
  typedef logic [ROW_BITS-1:0] row_t;

  typedef struct packed {
    logic [LANES*WORD_BITS-1:0] data;
    logic [ROW_BYTES_BITS-1:0] bytes;
    logic last;
    logic user;
    logic end_counted;
  } beat_t;

  typedef struct packed {
    logic valid;
    logic [VC_INDEX_BITS-1:0] vc;
    logic discard_read;
  } flight_t;

  // Read state
  count_t [VCS-1:0] read_r;
  row_t [VCS-1:0] local_r;
  logic [VCS-1:0] discard_r;
  logic [VCS-1:0] discard_toggle_r;
  logic [VCS-1:0] packet_toggle_r;
  logic [VCS-1:0] axi_mid_r;
  logic [VCS-1:0] pending_end_r;

  // Packet ends taken at the ports, for the counts of a re-base
  count_t [VCS-1:0] ends_taken_r;
  count_t [VCS-1:0] ends_taken_held_r;
  logic [VCS-1:0] end_taken;
  logic [VCS-1:0] end_made;
  logic [VCS-1:0] own_end_dropped;
  logic session_open_r;
  logic ends_pending_r;
  logic ends_valid_r;
  logic offer;

  // Arbitration
  logic [VCS-1:0] request;
  logic [VCS-1:0] busy;
  logic [VCS-1:0] available;
  logic pick_valid;
  logic [VC_INDEX_BITS-1:0] pick_vc;
  logic pick_discard;

  // Pipeline
  flight_t s1_r;
  flight_t s2_r;

  // Row outcome
  logic row_toggle;
  logic toggle_known;
  logic row_fail;
  logic same_packet;
  logic in_discard;
  logic consume_late;
  logic end_discard;
  logic drop_row;
  logic deliver;
  logic push_end;
  logic start_discard;
  logic counted;
  logic own_end_row;
  logic edac_correct_r;
  logic edac_fail_r;
  beat_t row_beat;
  beat_t end_beat;

  // Output FIFOs
  logic [VCS-1:0] fifo_push;
  beat_t [VCS-1:0] fifo_in;
  logic [VCS-1:0][FIFO_DEPTH_LOG2:0] fifo_count;
  logic [VCS-1:0] fifo_valid;
  logic [VCS-1:0] fifo_pop;
  beat_t [VCS-1:0] fifo_out;

  // Pick a VC with committed rows and room for them
  // A discarding VC needs no room, so a flush goes on while the user stalls.
  // It reads one row at a time and moves on only once it has seen the toggle.
  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      busy[v] = (s1_r.valid && (s1_r.vc == VC_INDEX_BITS'(v))) ||
          (s2_r.valid && (s2_r.vc == VC_INDEX_BITS'(v)));
      available[v] = (i_visible[v] != read_r[v]);
      request[v] = i_open && available[v] && (discard_r[v] ? !busy[v] :
          (32'(fifo_count[v]) + 32'(s1_r.valid && (s1_r.vc == VC_INDEX_BITS'(v))) +
           32'(s2_r.valid && (s2_r.vc == VC_INDEX_BITS'(v)))) < FIFO_DEPTH);
    end
  end

  ldg_vc_rr_arbiter #(
      .REQUESTERS(VCS),
      .INDEX_BITS(VC_INDEX_BITS)
  ) u_arbiter (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(request),
      .i_take   (1'b1),
      .o_valid  (pick_valid),
      .o_index  (pick_vc)
  );

  assign pick_discard  = discard_r[pick_vc];
  assign o_ram_rd_en   = pick_valid;
  assign o_ram_rd_addr = RAM_ADDR_BITS'(pick_vc * REGION_ROWS) + RAM_ADDR_BITS'(local_r[pick_vc]);

  // Carry the reads through the RAM and its output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_rebase) begin
      s1_r.valid <= 1'b0;
      s2_r.valid <= 1'b0;
    end else begin
      s1_r.valid <= pick_valid;
      s2_r.valid <= s1_r.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_r.vc <= pick_vc;
    s1_r.discard_read <= pick_discard;
    s2_r.vc <= s1_r.vc;
    s2_r.discard_read <= s1_r.discard_read;
  end

  assign o_ram_rd_capture = s1_r.valid;

  // Take the packet toggle from the sideband, or else from the lowest word that decodes
  always_comb begin
    row_toggle   = i_dec_toggle;
    toggle_known = !i_dec_sideband_fail;
    if (i_dec_sideband_fail) begin
      for (int lane = LANES - 1; lane >= 0; lane--) begin
        if (!i_dec_word_fail[lane]) begin
          row_toggle   = i_dec_word_toggle[lane];
          toggle_known = 1'b1;
        end
      end
    end
  end

  // Decide what the decoded row becomes
  // A row with no readable toggle copy is taken as part of the packet being
  // discarded.
  always_comb begin
    row_fail = (|i_dec_word_fail) || i_dec_sideband_fail;
    in_discard = discard_r[s2_r.vc];
    same_packet = !toggle_known || (row_toggle == discard_toggle_r[s2_r.vc]);
    consume_late = s2_r.valid && s2_r.discard_read && same_packet;
    end_discard = s2_r.valid && in_discard && !same_packet;
    drop_row = s2_r.valid && in_discard && same_packet;
    deliver = s2_r.valid && !s2_r.discard_read && !drop_row;
    push_end = deliver && row_fail;
    start_discard = push_end && !(!i_dec_sideband_fail && i_dec_last);
    counted = s2_r.valid && !(s2_r.discard_read && !same_packet);
    own_end_row = !i_dec_sideband_fail && i_dec_last && (i_dec_bytes == '0);

    row_beat.data = i_dec_words;
    row_beat.bytes = i_dec_bytes;
    row_beat.last = i_dec_last;
    row_beat.user = i_dec_error && i_dec_last;
    row_beat.end_counted = own_end_row;
    end_beat.data = i_dec_words;
    end_beat.bytes = '0;
    end_beat.last = 1'b1;
    end_beat.user = 1'b1;
    end_beat.end_counted = 1'b1;
  end

  // Register the error counts
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      edac_correct_r <= 1'b0;
      edac_fail_r <= 1'b0;
    end else begin
      edac_correct_r <= counted && i_dec_corrected && !row_fail;
      edac_fail_r <= counted && row_fail;
    end
  end

  assign o_edac_fail = 2'(edac_fail_r);
  assign o_edac_correct = 2'(edac_correct_r);

  // Move the read state of each VC
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_rebase) begin
      local_r <= '0;
      discard_r <= '0;
      discard_toggle_r <= '0;
      packet_toggle_r <= '0;
    end else begin
      for (int v = 0; v < VCS; v++) begin
        if ((pick_valid && !pick_discard && (pick_vc == VC_INDEX_BITS'(v))) ||
            (consume_late && (s2_r.vc == VC_INDEX_BITS'(v)))) begin
          local_r[v] <= (local_r[v] == LAST_ROW) ? '0 : local_r[v] + 1'b1;
        end
      end
      if (end_discard) begin
        discard_r[s2_r.vc] <= 1'b0;
        packet_toggle_r[s2_r.vc] <= row_toggle;
      end
      if (deliver && !row_fail) begin
        packet_toggle_r[s2_r.vc] <= i_dec_toggle ^ i_dec_last;
      end else if (push_end) begin
        discard_r[s2_r.vc] <= start_discard;
        discard_toggle_r[s2_r.vc] <= toggle_known ? row_toggle : packet_toggle_r[s2_r.vc];
        if (!i_dec_sideband_fail) begin
          packet_toggle_r[s2_r.vc] <= i_dec_toggle ^ i_dec_last;
        end
      end
    end
  end

  // Count rows read or discarded
  // Cleared only by a re-base, never by this domain's reset, so the link
  // side never sees it move while it computes credit.
  always_ff @(posedge i_clk) begin
    for (int v = 0; v < VCS; v++) begin
      if (i_rebase) begin
        read_r[v] <= '0;
      end else if (i_rst_n &&
                   ((pick_valid && !pick_discard && (pick_vc == VC_INDEX_BITS'(v))) ||
                    (consume_late && (s2_r.vc == VC_INDEX_BITS'(v))))) begin
        read_r[v] <= read_r[v] + 1'b1;
      end
    end
  end

  assign o_retired = read_r;

  // End packets cut by a reset of the link domain
  // The error end beat goes into the emptied FIFO before the port opens. The
  // packet stays open until that beat is taken, because a second reset of
  // the link domain can empty the FIFO again before then.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      axi_mid_r <= '0;
      pending_end_r <= '0;
    end else if (i_rebase) begin
      pending_end_r <= pending_end_r | axi_mid_r;
    end else begin
      for (int v = 0; v < VCS; v++) begin
        if (fifo_pop[v]) begin
          axi_mid_r[v] <= !fifo_out[v].last;
        end
      end
      if (i_up) begin
        pending_end_r <= '0;
      end
    end
  end

  // Count packet ends taken at the ports and error ends made here
  // Kept through this domain's reset and cleared by the re-base, which first
  // holds the count for the link side to read at its settle start. An error
  // end for an uncorrectable row counts when it is made, because its packet
  // is counted in EDAC_FAIL and must not count again when a reset empties the
  // beat. The error end made after a reset closes a packet already counted.
  // Neither counts when it is taken. A row with no bytes is an error end that
  // the receiver wrote and counted, and the link side leaves its packet out,
  // so it never counts here. When the discard after an uncorrectable row
  // meets one, the count made for that packet is taken back.
  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      end_taken[v] = fifo_pop[v] && fifo_out[v].last && !fifo_out[v].end_counted;
      end_made[v] = push_end && !own_end_row && (s2_r.vc == VC_INDEX_BITS'(v));
      own_end_dropped[v] = drop_row && own_end_row && (s2_r.vc == VC_INDEX_BITS'(v));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int v = 0; v < VCS; v++) begin
      if (i_rebase) begin
        ends_taken_r[v] <= '0;
      end else if (i_rst_n) begin
        ends_taken_r[v] <= ends_taken_r[v] + count_t'(end_taken[v]) + count_t'(end_made[v]) -
            count_t'(own_end_dropped[v]);
      end
    end
  end

  // Hold the count at each re-base, but never over an offered count
  // A re-base after a reset of this domain alone keeps the count that a
  // reset of the link domain left on offer, because its session never
  // opened since.
  always_ff @(posedge i_clk) begin
    if (i_rebase_start && !ends_pending_r && !ends_valid_r) begin
      ends_taken_held_r <= ends_taken_r;
    end
  end

  // Offer the held count after a re-base that cut an open session
  // Only a link-domain reset re-bases an open session with this side out of
  // reset. After a reset of this side the link side vouches for the count.
  // The link side takes the offer at its settle start, which a reset of this
  // domain can't foresee, so the offer is kept through that reset and
  // withdrawn only where both domains are in reset. A new offer is raised
  // once the link side has dropped its taken flag of the last one, and the
  // request waits for it.
  assign offer = i_rst_n && i_rebase && session_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_rebase) begin
      session_open_r <= 1'b0;
    end else if (i_open) begin
      session_open_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n && i_link_down) begin
      ends_pending_r <= 1'b0;
      ends_valid_r   <= 1'b0;
    end else if (offer) begin
      ends_pending_r <= 1'b1;
    end else if (ends_pending_r && !i_offer_taken) begin
      ends_pending_r <= 1'b0;
      ends_valid_r   <= 1'b1;
    end else if (i_rst_n && i_open) begin
      ends_valid_r <= 1'b0;
    end
  end

  assign o_ends_taken = ends_taken_held_r;
  assign o_ends_valid = ends_valid_r;
  assign o_ends_pending = ends_pending_r;

  // Fill the output FIFOs
  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      fifo_push[v] = (deliver && (s2_r.vc == VC_INDEX_BITS'(v))) || (i_up && pending_end_r[v]);
      fifo_in[v]   = (push_end || (i_up && pending_end_r[v])) ? end_beat : row_beat;
      fifo_pop[v]  = o_rx_tvalid[v] && i_rx_tready[v];
    end
  end

  for (genvar v = 0; v < VCS; v++) begin : g_fifo
    ldg_vc_rx_fifo #(
        .WIDTH($bits(beat_t)),
        .DEPTH_LOG2(FIFO_DEPTH_LOG2)
    ) u_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(i_rebase),
        .i_push (fifo_push[v]),
        .i_data (fifo_in[v]),
        .o_count(fifo_count[v]),
        .o_valid(fifo_valid[v]),
        .i_pop  (fifo_pop[v]),
        .o_data (fifo_out[v])
    );
  end

  // Present the FIFO heads
  // The FIFO entries have no reset, so the flags are gated by tvalid to keep
  // them known while no beat is presented.
  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      o_rx_tvalid[v] = i_rst_n && i_open && fifo_valid[v];
      o_rx_tdata[v]  = fifo_out[v].data;
      o_rx_tlast[v]  = o_rx_tvalid[v] && fifo_out[v].last;
      o_rx_tuser[v]  = o_rx_tvalid[v] && fifo_out[v].user;
      for (int b = 0; b < KEEP_BITS; b++) begin
        o_rx_tkeep[v][b] = !o_rx_tlast[v] || (ROW_BYTES_BITS'(b) < fifo_out[v].bytes);
      end
    end
  end

`ifndef SYNTHESIS
  // Ports closed in reset
  a_closed_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_rx_tvalid == '0)
  else $error("receive port valid in reset");

  // Held count changes only while none is offered
  a_offer_idle :
  assert property (@(posedge i_clk) offer |-> !ends_pending_r && !ends_valid_r)
  else $error("held count reloaded while offered to the link side");

  // Error ends wait only in a closed port
  a_pending_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_open |-> pending_end_r == '0)
  else $error("error end still pending with the port open");

  // Every readable copy of the toggle agrees
  for (genvar lane = 0; lane < LANES; lane++) begin : g_toggle_check
    a_toggle_copy :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        s2_r.valid && !i_dec_sideband_fail && !i_dec_word_fail[lane] |->
        i_dec_word_toggle[lane] == i_dec_toggle)
    else $error("toggle copy in word %0d differs from the sideband", lane);
  end

  for (genvar v = 0; v < VCS; v++) begin : g_check
    // AXI beat held until taken
    a_beat_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_open)
        o_rx_tvalid[v] && !i_rx_tready[v] |=> !i_open || (o_rx_tvalid[v] && $stable(
        o_rx_tdata[v]
    ) && $stable(
        o_rx_tlast[v]
    ) && $stable(
        o_rx_tuser[v]
    ) && $stable(
        o_rx_tkeep[v]
    )))
    else $error("receive beat on VC %0d changed before it was taken", v);

    // An error end of the receiver met by a discard follows a counted error end
    a_own_end_counted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        own_end_dropped[v] |-> ends_taken_r[v] != '0)
    else $error("VC %0d took back an error end count it never made", v);

    // Reads never pass the visible rows
    a_read_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_open)
        (i_visible[v] - read_r[v]) <= count_t'(REGION_ROWS))
    else $error("VC %0d read past its visible rows", v);
  end
`endif

endmodule
