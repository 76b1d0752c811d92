// Transmit VC buffer, user side

module ldg_vc_tx_write
  import ldg_pkg::*;
#(
    parameter int LANES = 4,
    parameter int VCS = 4,
    parameter int REGION_ROWS = 64,
    parameter int COUNT_BITS = CREDIT_BITS,
    parameter int VC_INDEX_BITS = (VCS > 1) ? $clog2(VCS) : 1,
    parameter int RAM_ADDR_BITS = $clog2(VCS * REGION_ROWS),
    parameter int BYTE_INDEX_BITS = $clog2(LANES * BYTES_PER_WORD)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Session
    input logic i_open,
    input logic i_rebase,
    input logic i_rebase_start,
    input logic i_link_down,

    // AXI4-Stream ports
    input  logic [VCS-1:0]                           i_tx_tvalid,
    output logic [VCS-1:0]                           o_tx_tready,
    input  logic [VCS-1:0][     LANES*WORD_BITS-1:0] i_tx_tdata,
    input  logic [VCS-1:0][LANES*BYTES_PER_WORD-1:0] i_tx_tkeep,
    input  logic [VCS-1:0]                           i_tx_tlast,
    input  logic [VCS-1:0]                           i_tx_tuser,

    // Crossing counts and state read by the link side
    input  logic [VCS-1:0][ COUNT_BITS-1:0] i_retired,
    output logic [VCS-1:0][ COUNT_BITS-1:0] o_written,
    output logic [VCS-1:0][REGION_ROWS-1:0] o_last_flags,
    output logic [VCS-1:0][ COUNT_BITS-1:0] o_ends_held,
    output logic                            o_ends_valid,
    input  logic                            i_offer_taken,
    output logic                            o_ends_pending,
    output logic [VCS-1:0][ COUNT_BITS-1:0] o_ends_unwritten,

    // RAM write
    output logic                                      o_ram_wr_en,
    output logic [  RAM_ADDR_BITS-1:0]                o_ram_wr_addr,
    output logic [          LANES-1:0][WORD_BITS-1:0] o_ram_wr_words,
    output logic                                      o_ram_wr_last,
    output logic [BYTE_INDEX_BITS-1:0]                o_ram_wr_bytes_m1,
    output logic                                      o_ram_wr_user
);

  localparam int ROW_BITS = $clog2(REGION_ROWS);
  localparam int KEEP_BITS = LANES * BYTES_PER_WORD;
  localparam int SKID_DEPTH = 2;
  localparam logic [ROW_BITS-1:0] LAST_ROW = ROW_BITS'(REGION_ROWS - 1);
  localparam logic [COUNT_BITS-1:0] REGION_COUNT = COUNT_BITS'(REGION_ROWS);

  typedef logic [LANES*WORD_BITS-1:0] row_data_t;

  typedef struct packed {
    row_data_t data;
    logic [BYTE_INDEX_BITS-1:0] bytes_m1;
    logic last;
    logic user;
  } beat_t;

  // Skid buffers
  beat_t [VCS-1:0][SKID_DEPTH-1:0] skid_r;
  logic [VCS-1:0] skid_head_r;
  logic [VCS-1:0][1:0] skid_count_r;
  logic [VCS-1:0] accept;
  logic [VCS-1:0] push;
  logic [VCS-1:0] pop;
  beat_t [VCS-1:0] in_beat;
  beat_t [VCS-1:0] head_beat;

  // Packet state at the ports
  logic [VCS-1:0] port_open_r;
  logic [VCS-1:0] drop_until_last_r;

  // Packet ends held when a link-domain reset cuts an open session
  logic session_open_r;
  logic [VCS-1:0][COUNT_BITS-1:0] ends_written_r;
  logic [VCS-1:0][COUNT_BITS-1:0] ends_held;
  logic [VCS-1:0][COUNT_BITS-1:0] ends_held_r;
  logic ends_pending_r;
  logic ends_valid_r;
  logic offer;

  // Packets that a reset of this domain cuts before any row is written
  logic [VCS-1:0][COUNT_BITS-1:0] starts_r;
  logic [VCS-1:0] mid_written_r;
  logic [VCS-1:0][COUNT_BITS-1:0] ends_unwritten_r;

  // Arbitration
  logic [VCS-1:0] request;
  logic pick_valid;
  logic [VC_INDEX_BITS-1:0] pick_vc;

  // Write stage
  logic wr_valid_r;
  logic [VC_INDEX_BITS-1:0] wr_vc_r;
  beat_t wr_beat_r;

  // Per-VC write state
  logic [VCS-1:0][COUNT_BITS-1:0] written_r;
  logic [VCS-1:0][COUNT_BITS-1:0] written_nxt;
  logic [VCS-1:0][ROW_BITS-1:0] local_r;
  logic [VCS-1:0] room_r;
  logic [REGION_ROWS-1:0] last_flags_r[VCS];

  // Take beats into the skid buffers
  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      o_tx_tready[v] = i_rst_n && i_open && (skid_count_r[v] != 2'd2);
      accept[v] = i_tx_tvalid[v] && o_tx_tready[v];
      push[v] = accept[v] && !drop_until_last_r[v];
      in_beat[v].data = i_tx_tdata[v];
      in_beat[v].last = i_tx_tlast[v];
      in_beat[v].user = i_tx_tuser[v] && i_tx_tlast[v];
      in_beat[v].bytes_m1 = BYTE_INDEX_BITS'(KEEP_BITS - 1);
      if (i_tx_tlast[v]) begin
        in_beat[v].bytes_m1 = '0;
        for (int b = 0; b < KEEP_BITS; b++) begin
          if (i_tx_tkeep[v][b]) begin
            in_beat[v].bytes_m1 = BYTE_INDEX_BITS'(b);
          end
        end
      end
      head_beat[v] = skid_r[v][skid_head_r[v]];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int v = 0; v < VCS; v++) begin
      if (push[v]) begin
        skid_r[v][skid_head_r[v]^(skid_count_r[v]==2'd1)] <= in_beat[v];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_rebase) begin
      skid_head_r  <= '0;
      skid_count_r <= '0;
    end else begin
      for (int v = 0; v < VCS; v++) begin
        if (pop[v]) begin
          skid_head_r[v] <= !skid_head_r[v];
        end
        skid_count_r[v] <= skid_count_r[v] + 2'(push[v]) - 2'(pop[v]);
      end
    end
  end

  // Track packets at the ports
  // A packet cut by a re-base is dropped up to its tlast when the port opens
  // again.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_open_r       <= '0;
      drop_until_last_r <= '0;
    end else if (i_rebase) begin
      port_open_r       <= '0;
      drop_until_last_r <= drop_until_last_r | port_open_r;
    end else begin
      for (int v = 0; v < VCS; v++) begin
        if (accept[v] && drop_until_last_r[v]) begin
          drop_until_last_r[v] <= !i_tx_tlast[v];
        end else if (accept[v]) begin
          port_open_r[v] <= !i_tx_tlast[v];
        end
      end
    end
  end

  // Pick one beat per cycle among ports with a beat and a free row
  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      request[v] = i_open && (skid_count_r[v] != 2'd0) && room_r[v];
    end
  end

  ldg_vc_rr_arbiter #(
      .REQUESTERS(VCS),
      .INDEX_BITS(VC_INDEX_BITS)
  ) u_arbiter (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_request(request),
      .i_take(1'b1),
      .o_valid(pick_valid),
      .o_index(pick_vc)
  );

  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      pop[v] = pick_valid && (pick_vc == VC_INDEX_BITS'(v));
    end
  end

  // Register the picked beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_rebase) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= pick_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_valid) begin
      wr_vc_r   <= pick_vc;
      wr_beat_r <= head_beat[pick_vc];
    end
  end

  // Write the row
  assign o_ram_wr_en = wr_valid_r;
  assign o_ram_wr_addr = RAM_ADDR_BITS'(wr_vc_r * REGION_ROWS) + RAM_ADDR_BITS'(local_r[wr_vc_r]);
  assign o_ram_wr_words = wr_beat_r.data;
  assign o_ram_wr_last = wr_beat_r.last;
  assign o_ram_wr_bytes_m1 = wr_beat_r.bytes_m1;
  assign o_ram_wr_user = wr_beat_r.user;

  // Keep last flags in flops beside the RAM for the link side
  always_ff @(posedge i_clk) begin
    if (wr_valid_r) begin
      last_flags_r[wr_vc_r][local_r[wr_vc_r]] <= wr_beat_r.last;
    end
  end

  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      o_last_flags[v] = last_flags_r[v];
    end
  end

  // Advance the write address
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_rebase) begin
      local_r <= '0;
    end else if (wr_valid_r) begin
      local_r[wr_vc_r] <= (local_r[wr_vc_r] == LAST_ROW) ? '0 : local_r[wr_vc_r] + 1'b1;
    end
  end

  // Count written rows
  // The count is cleared only by a re-base, never by this domain's reset, so
  // the link side never sees it move while it is reading.
  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      written_nxt[v] = written_r[v] + COUNT_BITS'(wr_valid_r && (wr_vc_r == VC_INDEX_BITS'(v)));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rebase) begin
      written_r <= '0;
    end else if (i_rst_n) begin
      written_r <= written_nxt;
    end
  end

  assign o_written = written_r;

  // Check for a free row, counting the beat in the write stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_rebase) begin
      room_r <= '0;
    end else begin
      for (int v = 0; v < VCS; v++) begin
        room_r[v] <= (written_nxt[v] + COUNT_BITS'(pop[v]) - i_retired[v]) < REGION_COUNT;
      end
    end
  end

  // Count packet ends written to the RAM
  always_ff @(posedge i_clk) begin
    if (i_rebase) begin
      ends_written_r <= '0;
    end else if (i_rst_n) begin
      for (int v = 0; v < VCS; v++) begin
        ends_written_r[v] <= ends_written_r[v] +
            COUNT_BITS'(wr_valid_r && wr_beat_r.last && (wr_vc_r == VC_INDEX_BITS'(v)));
      end
    end
  end

  // Count packets started at the ports and note a packet left open in the RAM
  // Both are kept through this domain's reset and cleared by the re-base,
  // like the written count.
  always_ff @(posedge i_clk) begin
    if (i_rebase) begin
      starts_r <= '0;
      mid_written_r <= '0;
    end else if (i_rst_n) begin
      for (int v = 0; v < VCS; v++) begin
        starts_r[v] <= starts_r[v] +
            COUNT_BITS'(accept[v] && !drop_until_last_r[v] && !port_open_r[v]);
        if (wr_valid_r && (wr_vc_r == VC_INDEX_BITS'(v))) begin
          mid_written_r[v] <= !wr_beat_r.last;
        end
      end
    end
  end

  // Hold the packets with no row written, in reset and at each re-base
  // The counts are frozen in this domain's reset, so the value taken there
  // holds through the flush, where the link side reads it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_rebase_start) begin
      for (int v = 0; v < VCS; v++) begin
        ends_unwritten_r[v] <= starts_r[v] - ends_written_r[v] - COUNT_BITS'(mid_written_r[v]);
      end
    end
  end

  assign o_ends_unwritten = ends_unwritten_r;

  // Gather every packet the buffer holds, from the RAM to the port
  // Ends in the write stage and the skid buffers are lost with the re-base,
  // and a packet still open at the port is cut, so each counts here too.
  always_comb begin
    for (int v = 0; v < VCS; v++) begin
      ends_held[v] = ends_written_r[v] +
          COUNT_BITS'(wr_valid_r && wr_beat_r.last && (wr_vc_r == VC_INDEX_BITS'(v))) +
          COUNT_BITS'((skid_count_r[v] != 2'd0) && skid_r[v][skid_head_r[v]].last) +
          COUNT_BITS'((skid_count_r[v] == 2'd2) && skid_r[v][!skid_head_r[v]].last) +
          COUNT_BITS'(port_open_r[v]);
    end
  end

  // Keep the ends held at the first re-base after an open session
  // Only a link-domain reset re-bases an open session with this side out of
  // reset. The link side subtracts the ends it retired and counts the rest
  // as dropped.
  assign offer = i_rst_n && i_rebase && session_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_rebase) begin
      session_open_r <= 1'b0;
    end else if (i_open) begin
      session_open_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (offer) begin
      ends_held_r <= ends_held;
    end
  end

  // Offer the held ends to the link side
  // The link side takes them at its settle start, which a reset of this
  // domain can't foresee, so the offer is kept through that reset and
  // withdrawn only where both domains are in reset. A new offer is raised
  // once the link side has dropped its taken flag of the last one, and the
  // request waits for it.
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

  assign o_ends_held = ends_held_r;
  assign o_ends_valid = ends_valid_r;
  assign o_ends_pending = ends_pending_r;

`ifndef SYNTHESIS
  // Ports closed in reset
  a_closed_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> o_tx_tready == '0)
  else $error("transmit port ready in reset");

  // Held ends change only while none are offered
  a_offer_idle :
  assert property (@(posedge i_clk) offer |-> !ends_pending_r && !ends_valid_r)
  else $error("held ends reloaded while offered to the link side");

  // Skid buffers never overflow
  for (genvar v = 0; v < VCS; v++) begin : g_check
    a_skid_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_count_r[v] <= 2'd2)
    else $error("skid buffer %0d over its depth", v);

    // Region never overfills
    a_region_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_open)
        (written_r[v] - i_retired[v]) <= REGION_COUNT)
    else $error("transmit region %0d overfilled", v);

    // Beat held while not accepted
    a_tready_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_tx_tready[v] && !i_tx_tvalid[v] && i_open |=> o_tx_tready[v] || !i_open)
    else $error("tready dropped without a transfer on port %0d", v);
  end
`endif

endmodule
