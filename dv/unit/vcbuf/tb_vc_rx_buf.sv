// Receive VC buffer unit test

`timescale 1ns / 1ps

module tb_vc_rx_buf #(
    parameter int LANES = 4,
    parameter int VCS = 4,
    parameter int RX_FRAMES = 4
);

  // Sizes restated from the specification
  localparam int ROW_BYTES = 4 * LANES;
  localparam int UNIT_ROWS = (64 + LANES - 1) / LANES;
  localparam int REGION_ROWS = RX_FRAMES * UNIT_ROWS;
  localparam int FRAME_WORDS_RAW = (32 * LANES < 64) ? 32 * LANES : 64;
  localparam int FRAME_ROWS = (FRAME_WORDS_RAW - FRAME_WORDS_RAW % LANES) / LANES;
  localparam int BYTES_BITS = $clog2(ROW_BYTES + 1);
  localparam int OUTPUT_FIFO_BEATS = 4;
  localparam int CYCLE_LIMIT = 600000;

  // RAM geometry, from the row layout and the two-port wrapper's documentation
  // Each word is stored with a copy of the packet toggle.
  localparam int WORD_CODE_BITS = 40;
  localparam int SIDEBAND_BITS = BYTES_BITS + 3;
  localparam int SIDEBAND_CODE_BITS = ldg_pkg::secded_width(SIDEBAND_BITS);
  localparam int RAM_WORDS = VCS * REGION_ROWS;
  localparam int RAM_WIDTH = LANES * WORD_CODE_BITS + SIDEBAND_CODE_BITS;
  localparam bit MACRO = RAM_WORDS * RAM_WIDTH > 4096;
  localparam int MACRO_DEPTH = (RAM_WORDS <= 256) ? 256 : (RAM_WORDS <= 512) ? 512 : 1024;
  localparam int MACRO_ROWS = (RAM_WORDS + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int MACRO_COLUMNS = (RAM_WIDTH + 31) / 32;

  typedef enum {
    END_GOOD,
    END_USER,
    END_CUT
  } end_e;

  // A packet as the far end sends it, and how it must come out
  typedef struct {
    int id;
    int length;
    bit user;
    int cut_bytes;
    int first_row;
    bit own_end;
  } packet_t;

  // Clocks and resets
  logic user_clk = 1'b0;
  logic link_clk = 1'b0;
  logic user_rst_n = 1'b0;
  logic link_rst_n = 1'b0;

  always #5.208 user_clk = !user_clk;
  initial begin
    #2.3;
    forever #6.4 link_clk = !link_clk;
  end

  // DUT ports
  logic link_reset;
  logic wr_valid;
  logic [2:0] wr_vc;
  logic [LANES-1:0][31:0] wr_data;
  logic wr_last;
  logic [BYTES_BITS-1:0] wr_bytes;
  logic wr_error;
  logic commit;
  logic rewind;
  logic [2:0] frame_vc;
  logic free_valid;
  logic [2:0] free_vc;
  logic [5:0] free_rows;
  logic [VCS-1:0][11:0] credit_limit;
  logic [VCS-1:0] emptied;
  logic [VCS-1:0] rx_tvalid;
  logic [VCS-1:0] rx_tready;
  logic [VCS-1:0][LANES*32-1:0] rx_tdata;
  logic [VCS-1:0][LANES*4-1:0] rx_tkeep;
  logic [VCS-1:0] rx_tlast;
  logic [VCS-1:0] rx_tuser;
  logic [1:0] edac_correct;
  logic [1:0] edac_fail;
  logic [VCS-1:0] drop_rx_reset;

  ldg_vc_rx_buf #(
      .LANES(LANES),
      .VCS(VCS),
      .RX_FRAMES(RX_FRAMES)
  ) u_dut (
      .i_user_clk     (user_clk),
      .i_user_rst_n   (user_rst_n),
      .i_link_clk     (link_clk),
      .i_link_rst_n   (link_rst_n),
      .i_link_reset   (link_reset),
      .i_wr_valid     (wr_valid),
      .i_wr_vc        (wr_vc),
      .i_wr_data      (wr_data),
      .i_wr_last      (wr_last),
      .i_wr_bytes     (wr_bytes),
      .i_wr_error     (wr_error),
      .i_commit       (commit),
      .i_rewind       (rewind),
      .i_frame_vc     (frame_vc),
      .i_free_valid   (free_valid),
      .i_free_vc      (free_vc),
      .i_free_rows    (free_rows),
      .o_credit_limit (credit_limit),
      .o_emptied      (emptied),
      .o_rx_tvalid    (rx_tvalid),
      .i_rx_tready    (rx_tready),
      .o_rx_tdata     (rx_tdata),
      .o_rx_tkeep     (rx_tkeep),
      .o_rx_tlast     (rx_tlast),
      .o_rx_tuser     (rx_tuser),
      .o_edac_correct (edac_correct),
      .o_edac_fail    (edac_fail),
      .o_drop_rx_reset(drop_rx_reset)
  );

  function automatic void fail(string reason);
    $display("TEST FAILED: %s", reason);
    $fatal(1, reason);
  endfunction

  // Ports close within four user cycles of a link domain reset
  // The reset reaches the user side through a two-stage synchronizer.
  int link_reset_user_cycles;

  always @(posedge user_clk) begin
    if (link_rst_n) begin
      link_reset_user_cycles <= 0;
    end else begin
      link_reset_user_cycles <= link_reset_user_cycles + 1;
      if (link_reset_user_cycles >= 4 && rx_tvalid != '0) begin
        fail("receive port valid with the link domain in reset");
      end
    end
  end

  // Cycle watchdog
  int link_cycles;
  always @(posedge link_clk) begin
    link_cycles++;
    if (link_cycles > CYCLE_LIMIT) fail("watchdog expired");
  end

  // Packet contents
  function automatic logic [7:0] packet_byte(int vc, int id, int index);
    int unsigned mix;
    mix = (vc * 32'h9E3779B1) ^ (id * 32'h85EBCA77) ^ (index * 32'hC2B2AE3D) ^ 32'h5bd1e995;
    mix ^= mix >> 15;
    mix *= 32'h2C1B3C6D;
    mix ^= mix >> 12;
    return mix[7:0];
  endfunction

  // Model state
  packet_t expected[VCS][$];
  int skippable_below[VCS];
  int next_id[VCS];
  logic [11:0] rows_sent[VCS];
  int rows_committed[VCS];
  int delivered_packets;
  int cut_packets;
  int expected_rx_drops;
  int seen_rx_drops;
  int outstanding[VCS];
  bit open_counted[VCS];
  bit deferred[VCS];
  int stray_ends[VCS][$];
  bit emptying_model[VCS];
  bit count_drops;
  int lost_packets;
  int injected_correctable;
  int injected_uncorrectable;
  int seen_correct;
  int seen_fail;
  int emptied_count[VCS];
  bit cut_pending[VCS];

  // Far end: packets cut into frames of whole rows
  bit sender_enable;
  bit sender_pause;
  int rewind_percent;
  int abandon_percent;
  int free_percent;
  int gap_percent;
  bit send_busy;
  bit packet_open[VCS];
  int packet_id[VCS];
  int packet_length[VCS];
  bit packet_user[VCS];
  int packet_sent_rows[VCS];
  bit discard_continuation[VCS];
  int forced_length[VCS][$];
  int only_vc = -1;
  bit short_packets;

  function automatic logic [11:0] credit_left(int vc);
    return credit_limit[vc] - rows_sent[vc];
  endfunction

  // Write one row of a VC
  task automatic write_row(int vc, int id, int row_index, int length, bit error, bit error_end);
    int remaining;
    @(posedge link_clk);
    while ($urandom_range(
        99
    ) < gap_percent) begin
      wr_valid <= 1'b0;
      @(posedge link_clk);
    end
    remaining = length - row_index * ROW_BYTES;
    wr_valid <= 1'b1;
    wr_vc <= 3'(vc);
    for (int b = 0; b < ROW_BYTES; b++) begin
      wr_data[b/4][8*(b%4)+:8] <= (b < remaining) ? packet_byte(vc, id, row_index * ROW_BYTES + b) :
          8'h00;
    end
    if (error_end) begin
      wr_last  <= 1'b1;
      wr_bytes <= '0;
      wr_error <= 1'b1;
    end else begin
      wr_last  <= (remaining <= ROW_BYTES);
      wr_bytes <= BYTES_BITS'((remaining < ROW_BYTES) ? remaining : ROW_BYTES);
      wr_error <= error && (remaining <= ROW_BYTES);
    end
  endtask

  task automatic end_frame(int vc, bit keep);
    @(posedge link_clk);
    wr_valid <= 1'b0;
    commit   <= keep;
    rewind   <= !keep;
    frame_vc <= 3'(vc);
    @(posedge link_clk);
    commit <= 1'b0;
    rewind <= 1'b0;
  endtask

  // Report rows of a frame accepted but not stored
  task automatic free_frame(int vc, int rows);
    @(posedge link_clk);
    wr_valid <= 1'b0;
    free_valid <= 1'b1;
    free_vc <= 3'(vc);
    free_rows <= 6'(rows);
    rows_sent[vc] += 12'(rows);
    @(posedge link_clk);
    free_valid <= 1'b0;
  endtask

  // Send the next frame of a VC, replaying it after a rewind
  task automatic send_frame(int vc);
    int rows;
    int first;
    int total_rows;
    bit keep;
    if (!packet_open[vc]) begin
      int kind;
      kind = $urandom_range(9);
      packet_open[vc] = 1'b1;
      packet_id[vc] = next_id[vc];
      next_id[vc]++;
      if (kind < 3) packet_length[vc] = $urandom_range(ROW_BYTES, 1);
      else if (kind < 5) packet_length[vc] = ROW_BYTES * $urandom_range(2 * FRAME_ROWS, 1);
      else packet_length[vc] = $urandom_range(ROW_BYTES * FRAME_ROWS * 3, 1);
      packet_user[vc] = ($urandom_range(15) == 0);
      if (short_packets) packet_length[vc] = $urandom_range(ROW_BYTES, 1);
      if (forced_length[vc].size() != 0) begin
        packet_length[vc] = forced_length[vc].pop_front();
        packet_user[vc]   = 1'b0;
      end
      packet_sent_rows[vc] = 0;
      discard_continuation[vc] = 1'b0;
      expected[vc].push_back('{packet_id[vc], packet_length[vc], packet_user[vc], -1,
                             rows_committed[vc], 1'b0});
      if (trace)
        $display(
            "%0t packet VC %0d id %0d length %0d first row %0d",
            $time,
            vc,
            packet_id[vc],
            packet_length[vc],
            rows_committed[vc]
        );
    end
    total_rows = (packet_length[vc] + ROW_BYTES - 1) / ROW_BYTES;
    first = packet_sent_rows[vc];
    if (trace)
      $display(
          "%0t frame VC %0d id %0d from row %0d of %0d discard %0b",
          $time,
          vc,
          packet_id[vc],
          first,
          total_rows,
          discard_continuation[vc]
      );
    rows = total_rows - first;
    if (rows > FRAME_ROWS) rows = FRAME_ROWS;

    // A first frame pays one row more, for the error end row its packet may need
    rows_sent[vc] += 12'(rows) + 12'(first == 0);

    // A continuation after the buffer was emptied is accepted and not stored
    if (discard_continuation[vc]) begin
      free_frame(vc, rows);
      packet_sent_rows[vc] += rows;
      if (packet_sent_rows[vc] == total_rows) packet_open[vc] = 1'b0;
      rows_sent[vc] -= 12'(rows);
      return;
    end

    forever begin
      for (int r = 0; r < rows; r++) begin
        write_row(vc, packet_id[vc], first + r, packet_length[vc], packet_user[vc], 1'b0);
      end
      keep = ($urandom_range(99) >= rewind_percent);
      // A continuation whose buffer was emptied while it arrived is not stored
      @(posedge link_clk);
      wr_valid <= 1'b0;
      if (discard_continuation[vc] && first != 0) begin
        end_frame(vc, 1'b0);
        free_frame(vc, rows);
        rows_sent[vc] -= 12'(rows);
        packet_sent_rows[vc] += rows;
        if (packet_sent_rows[vc] == total_rows) packet_open[vc] = 1'b0;
        return;
      end
      end_frame(vc, keep);
      if (keep) break;
    end
    // A first frame stored after the buffer was emptied opens the packet again
    // A packet stored while its VC is being emptied counts as dropped when
    // its end shows that the far end ended it.
    if (first == 0) begin
      discard_continuation[vc] = 1'b0;
      if (emptying_model[vc]) begin
        deferred[vc] = 1'b1;
      end else begin
        outstanding[vc]++;
        open_counted[vc] = 1'b1;
      end
    end
    rows_committed[vc] += rows;
    packet_sent_rows[vc] += rows;
    if (packet_sent_rows[vc] == total_rows) begin
      packet_open[vc] = 1'b0;
      open_counted[vc] = 1'b0;
      if (deferred[vc]) expected_rx_drops++;
      deferred[vc] = 1'b0;
    end else if ($urandom_range(99) < abandon_percent) begin
      abandon(vc);
    end
  endtask

  // End an open packet with an error end row, as the receiver does
  // The receiver counts that packet, so the buffer must not count it again.
  // A packet already cut at a damaged row keeps that cut, because the
  // buffer ends it there and discards the rest, error end row included, and
  // its error end beat closes it in the model as before.
  task automatic abandon(int vc);
    bit cut_here;
    write_row(vc, packet_id[vc], 0, packet_length[vc], 1'b1, 1'b1);
    end_frame(vc, 1'b1);
    own_end_rows[vc][rows_committed[vc]] = 1'b1;
    rows_committed[vc]++;
    packet_open[vc] = 1'b0;
    // The model moves once the row has committed, so that a VC zeroed just
    // before counts the packet as still open
    cut_here = 1'b0;
    foreach (expected[vc][i]) begin
      if (expected[vc][i].id == packet_id[vc] && expected[vc][i].cut_bytes < 0) begin
        expected[vc][i].cut_bytes = packet_sent_rows[vc] * ROW_BYTES;
        expected[vc][i].own_end = 1'b1;
        cut_here = 1'b1;
      end
    end
    if (trace)
      $display("%0t error end VC %0d id %0d cut %0b counted %0b deferred %0b", $time, vc,
               packet_id[vc], cut_here, open_counted[vc], deferred[vc]);
    if (cut_here && open_counted[vc]) outstanding[vc]--;
    open_counted[vc] = 1'b0;
    deferred[vc] = 1'b0;
    // An error end row stored after its packet was emptied comes out alone
    if (cut_here && packet_id[vc] < skippable_below[vc] && !emptying_model[vc]) begin
      stray_ends[vc].push_back(packet_id[vc]);
    end
  endtask

  // Pick VCs with credit for a full frame
  initial begin
    wr_valid = 1'b0;
    commit = 1'b0;
    rewind = 1'b0;
    free_valid = 1'b0;
    link_reset = 1'b0;
    wr_vc = '0;
    frame_vc = '0;
    free_vc = '0;
    free_rows = '0;
    wr_data = '0;
    wr_last = 1'b0;
    wr_bytes = '0;
    wr_error = 1'b0;
    forever begin
      @(posedge link_clk);
      send_busy = 1'b0;
      if (link_rst_n && !sender_pause) begin
        int vc;
        vc = (only_vc >= 0) ? only_vc : $urandom_range(VCS - 1);
        // Open packets are finished even when no new packet may start
        if ((sender_enable || packet_open[vc]) && credit_left(
                vc
            ) >= 12'(FRAME_ROWS + 1) && credit_left(
                vc
            ) < 12'h800) begin
          send_busy = 1'b1;
          if ($urandom_range(99) < free_percent && !packet_open[vc]) begin
            free_frame(vc, $urandom_range(FRAME_ROWS, 1));
          end else begin
            send_frame(vc);
          end
        end
      end
    end
  end

  // Credit never offers more than the region
  int credit_check_hold;
  logic [11:0] limit_before[VCS];
  bit limit_known[VCS];

  // The limit never goes back between link resets
  always @(posedge link_clk) begin
    for (int vc = 0; vc < VCS; vc++) begin
      if (!link_rst_n || link_reset) begin
        limit_known[vc] = 1'b0;
      end else begin
        if (limit_known[vc] && 12'(credit_limit[vc] - limit_before[vc]) >= 12'h800) begin
          fail($sformatf("VC %0d credit limit went back from %0d to %0d", vc, limit_before[vc],
                         credit_limit[vc]));
        end
        limit_before[vc] = credit_limit[vc];
        limit_known[vc]  = 1'b1;
      end
    end
  end

  always @(posedge link_clk) begin
    if (credit_check_hold > 0) begin
      credit_check_hold--;
    end else if (link_rst_n) begin
      for (int vc = 0; vc < VCS; vc++) begin
        if (credit_left(vc) > 12'(REGION_ROWS - 1) && credit_left(vc) < 12'h800) begin
          fail($sformatf("VC %0d credit %0d rows past the sent rows", vc, credit_left(vc)));
        end
      end
    end
  end

  // Sink with random stalls
  int ready_percent[VCS];
  logic [7:0] partial[VCS][$];
  bit sink_stalled[VCS];

  always @(posedge user_clk) begin
    for (int vc = 0; vc < VCS; vc++) begin
      rx_tready[vc] <= !sink_stalled[vc] && ($urandom_range(99) < ready_percent[vc]);
    end
  end

  // Match a received packet to the expected head, skipping lost packets
  function automatic void deliver(int vc, end_e kind);
    packet_t head;
    bit match;
    // A lone error end row closes the packet it was written for
    if (kind == END_CUT && partial[vc].size() == 0 && stray_ends[vc].size() != 0) begin
      while (expected[vc].size() != 0 && expected[vc][0].id != stray_ends[vc][0]) begin
        void'(expected[vc].pop_front());
        lost_packets++;
      end
      void'(stray_ends[vc].pop_front());
    end
    forever begin
      if (expected[vc].size() == 0) fail($sformatf("VC %0d received a packet nobody sent", vc));
      head  = expected[vc][0];
      match = 1'b1;
      if (kind == END_CUT) begin
        // Only a damaged row, an abandoned packet or a reset may cut a packet
        if (head.id < skippable_below[vc]) begin
          // A reset may cut a packet anywhere
          if (head.cut_bytes >= 0 && partial[vc].size() > head.cut_bytes) match = 1'b0;
        end else if (head.cut_bytes < 0 || partial[vc].size() != head.cut_bytes) begin
          match = 1'b0;
        end
        if (partial[vc].size() > head.length) match = 1'b0;
      end else begin
        if (head.cut_bytes >= 0 || partial[vc].size() != head.length) match = 1'b0;
        if ((kind == END_USER) != head.user) match = 1'b0;
      end
      for (int b = 0; b < partial[vc].size() && match; b++) begin
        if (partial[vc][b] != packet_byte(vc, head.id, b)) match = 1'b0;
      end
      if (match) break;
      if (head.id < skippable_below[vc]) begin
        if (trace)
          $display(
              "%0t VC %0d skips packet %0d (%0d bytes, cut %0d) for %0d bytes %s",
              $time,
              vc,
              head.id,
              head.length,
              head.cut_bytes,
              partial[vc].size(),
              kind.name()
          );
        void'(expected[vc].pop_front());
        lost_packets++;
      end else begin
        fail($sformatf(
             "VC %0d packet %0d: received %0d bytes (%s), expected %0d bytes, user %0b, cut at %0d",
             vc,
             head.id,
             partial[vc].size(),
             kind.name(),
             head.length,
             head.user,
             head.cut_bytes
             ));
      end
    end
    // The receiver's own error end closes a packet that the buffer never counts
    if (!(kind == END_CUT && head.own_end)) outstanding[vc]--;
    void'(expected[vc].pop_front());
    if (kind == END_CUT) cut_packets++;
    else delivered_packets++;
    partial[vc].delete();
  endfunction

  // Note a settle start whose count fell below zero
  bit below_zero_seen;

  always @(posedge link_clk) begin
    if (link_rst_n && u_dut.link_settle_start) begin
      for (int vc = 0; vc < VCS; vc++) begin
        if (u_dut.ends_lost[vc][11]) below_zero_seen = 1'b1;
      end
    end
  end

  // Note an offer of held ends raised while the user side sees the last one as taken
  bit offer_while_taken;

  always @(posedge user_clk) begin
    if (user_rst_n && u_dut.u_read.offer && u_dut.user_offer_taken) offer_while_taken = 1'b1;
  end

  // Count the link edges that sample the user side's offer withdrawn, up to the next settle start
  bit count_withdrawn;
  int withdrawn_samples;

  always @(posedge link_clk) begin
    if (count_withdrawn && !u_dut.user_ends_valid) withdrawn_samples++;
    if (link_rst_n && u_dut.link_settle_start) count_withdrawn = 1'b0;
  end

  // Count packets dropped by resets
  always @(posedge link_clk) begin
    if (link_rst_n && count_drops) seen_rx_drops += $countones(drop_rx_reset);
  end

  always @(posedge user_clk) begin
    if (!user_rst_n) begin
      for (int vc = 0; vc < VCS; vc++) partial[vc].delete();
    end else begin
      for (int vc = 0; vc < VCS; vc++) begin
        if (rx_tvalid[vc] && rx_tready[vc]) begin
          if (trace)
            $display(
                "%0t beat VC %0d last %0b keep %h user %0b data %h",
                $time,
                vc,
                rx_tlast[vc],
                rx_tkeep[vc],
                rx_tuser[vc],
                rx_tdata[vc][31:0]
            );
          if (!rx_tlast[vc] && rx_tkeep[vc] != '1) fail("beat inside a packet not full");
          if (!rx_tlast[vc] && rx_tuser[vc]) fail("tuser before the last beat");
          if (rx_tlast[vc] && rx_tkeep[vc] == '0) begin
            if (!rx_tuser[vc]) fail("empty last beat without tuser");
            deliver(vc, END_CUT);
          end else begin
            for (int b = 0; b < ROW_BYTES; b++) begin
              if (rx_tkeep[vc][b]) partial[vc].push_back(rx_tdata[vc][8*b+:8]);
              if (b > 0 && rx_tkeep[vc][b] && !rx_tkeep[vc][b-1]) fail("tkeep not contiguous");
            end
            if (rx_tlast[vc]) deliver(vc, rx_tuser[vc] ? END_USER : END_GOOD);
          end
        end
      end
    end
  end

  // Count error corrections and failures
  always @(posedge user_clk) begin
    if (user_rst_n) begin
      seen_correct += int'(edac_correct);
      seen_fail += int'(edac_fail);
    end
  end

  // Empty buffers drop their open packet's continuations
  always @(posedge link_clk) begin
    for (int vc = 0; vc < VCS; vc++) begin
      if (link_rst_n && emptied[vc]) begin
        if (trace)
          $display("%0t emptied VC %0d open %0b id %0d", $time, vc, packet_open[vc], packet_id[vc]);
        emptied_count[vc]++;
        emptying_model[vc] = 1'b0;
        if (packet_open[vc] && packet_sent_rows[vc] != 0) discard_continuation[vc] = 1'b1;
        // The packet still open when its VC is zeroed counts there
        if (deferred[vc]) expected_rx_drops++;
        deferred[vc] = 1'b0;
        skippable_below[vc] = next_id[vc];
        rows_committed[vc]  = 0;
        injected_rows[vc].delete();
        own_end_rows[vc].delete();
      end
    end
  end

  // Inject errors into committed rows not yet read
  int inject_address;
  int inject_bits[2];
  int inject_count;
  bit injected_rows[VCS][int];
  bit own_end_rows[VCS][int];
  event inject_request;

  if (!MACRO) begin : g_inject_flop
    always @(inject_request) begin
      for (int i = 0; i < inject_count; i++) begin
        u_dut.u_ram.g_flop.memory[inject_address][inject_bits[i]] ^= 1'b1;
      end
    end
  end else begin : g_inject_macro
    for (genvar r = 0; r < MACRO_ROWS; r++) begin : g_row
      for (genvar c = 0; c < MACRO_COLUMNS; c++) begin : g_column
        always @(inject_request) begin
          for (int i = 0; i < inject_count; i++) begin
            if (inject_address / MACRO_DEPTH == r && inject_bits[i] / 32 == c) begin
              u_dut.u_ram.g_macro.g_row[r].g_column[c].g_shape.u_macro.memory[inject_address % MACRO_DEPTH][inject_bits[i] % 32] ^= 1'b1;
            end
          end
        end
      end
    end
  end

  // Cut the expected packet that holds a damaged row
  function automatic bit cut_packet(int vc, int row);
    foreach (expected[vc][i]) begin
      int rows;
      rows = (expected[vc][i].length + ROW_BYTES - 1) / ROW_BYTES;
      if (expected[vc][i].cut_bytes >= 0) rows = expected[vc][i].cut_bytes / ROW_BYTES + 1;
      if (row >= expected[vc][i].first_row && row < expected[vc][i].first_row + rows) begin
        if (expected[vc][i].cut_bytes >= 0 && expected[vc][i].cut_bytes / ROW_BYTES <= row - expected[vc][i].first_row) begin
          return 1'b0;
        end
        expected[vc][i].cut_bytes = (row - expected[vc][i].first_row) * ROW_BYTES;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic inject(bit uncorrectable, bit on_last);
    int vc;
    int low;
    int high;
    int row;
    int position;
    vc = $urandom_range(VCS - 1);
    if (uncorrectable && cut_pending[vc]) return;
    low  = int'(u_dut.u_read.read_r[vc]) + 4;
    high = rows_committed[vc] - 2;
    if (high < low) return;
    row = $urandom_range(high, low);
    if (on_last) begin
      // Move to the last row of its packet
      foreach (expected[vc][i]) begin
        int rows;
        rows = (expected[vc][i].length + ROW_BYTES - 1) / ROW_BYTES;
        if (expected[vc][i].cut_bytes < 0 && row >= expected[vc][i].first_row &&
            expected[vc][i].first_row + rows - 1 <= high && expected[vc][i].first_row + rows - 1 >= row) begin
          row = expected[vc][i].first_row + rows - 1;
          break;
        end
      end
    end
    if (injected_rows[vc].exists(row)) return;
    // A damaged error end row of the receiver has its own rule, tested on its own
    if (uncorrectable && own_end_rows[vc].exists(row)) return;
    inject_address = vc * REGION_ROWS + row % REGION_ROWS;
    position = $urandom_range(LANES);
    for (int i = 0; i < 2; i++) begin
      inject_bits[i] = (position == LANES) ? LANES * WORD_CODE_BITS + $urandom_range(
          SIDEBAND_CODE_BITS - 1) : position * WORD_CODE_BITS + $urandom_range(WORD_CODE_BITS - 1);
    end
    if (uncorrectable) begin
      if (inject_bits[0] == inject_bits[1]) return;
      if (!cut_packet(vc, row)) return;
      cut_pending[vc] = 1'b1;
      injected_uncorrectable++;
      inject_count = 2;
    end else begin
      injected_correctable++;
      inject_count = 1;
    end
    injected_rows[vc][row] = 1'b1;
    if (trace)
      $display(
          "%0t inject %0b VC %0d row %0d address %0d bits %0d %0d (read %0d committed %0d)",
          $time,
          uncorrectable,
          vc,
          row,
          inject_address,
          inject_bits[0],
          inject_bits[1],
          u_dut.u_read.read_r[vc],
          rows_committed[vc]
      );
    ->inject_request;
    // Let the flip land before the next request reuses the address
    #0.01;
  endtask

  // Flip two bits of one codeword of a stored row, the sideband at LANES
  task automatic damage_row(int vc, int row, int position);
    int base;
    int width;
    base = position * WORD_CODE_BITS;
    width = (position == LANES) ? SIDEBAND_CODE_BITS : WORD_CODE_BITS;
    inject_address = vc * REGION_ROWS + row % REGION_ROWS;
    inject_bits[0] = base + $urandom_range(width - 1);
    inject_bits[1] = base + (inject_bits[0] - base + 1 + $urandom_range(width - 2)) % width;
    inject_count = 2;
    injected_rows[vc][row] = 1'b1;
    injected_uncorrectable++;
    if (trace)
      $display(
          "%0t damage VC %0d row %0d codeword %0d bits %0d %0d",
          $time,
          vc,
          row,
          position,
          inject_bits[0],
          inject_bits[1]
      );
    ->inject_request;
    #0.01;
  endtask

  // Rows the user side has read or discarded, on the model's count
  function automatic int rows_read(int vc);
    return rows_committed[vc] - ((rows_committed[vc] - int'(u_dut.u_read.read_r[vc])) & 4095);
  endfunction

  function automatic int packet_rows(packet_t packet);
    return (packet.length + ROW_BYTES - 1) / ROW_BYTES;
  endfunction

  // Stall every sink, fill the output FIFO of one VC with a packet and store two more behind
  // it, the first of middle_rows and part of a row
  task automatic store_behind_full_fifo(input int middle_rows, input int stored_beyond,
                                        input string what, output int vc, output int base_read,
                                        output int base_committed);
    int waited;
    drain(40000);
    vc = $urandom_range(VCS - 1);
    for (int v = 0; v < VCS; v++) sink_stalled[v] = 1'b1;
    base_read = rows_read(vc);
    base_committed = rows_committed[vc];
    forced_length[vc].push_back(OUTPUT_FIFO_BEATS * ROW_BYTES);
    forced_length[vc].push_back(middle_rows * ROW_BYTES + $urandom_range(ROW_BYTES, 1));
    forced_length[vc].push_back(ROW_BYTES + $urandom_range(ROW_BYTES, 1));
    only_vc = vc;
    sender_enable = 1'b1;
    waited = 0;
    while (rows_committed[vc] < base_committed + OUTPUT_FIFO_BEATS + stored_beyond || rows_read(
        vc
    ) != base_read + OUTPUT_FIFO_BEATS) begin
      @(posedge link_clk);
      waited++;
      if (waited > 20000) fail($sformatf("VC %0d did not %s", vc, what));
    end
    sender_enable = 1'b0;
    only_vc = -1;
  endtask

  // Stall every sink, fill the output FIFO of one VC with a packet and store the first frame
  // of a long one behind it, with no abandoned frames, then pause the sender
  task automatic store_first_frame_behind_full_fifo(output int vc, output int base_committed,
                                                    output int saved_abandon_percent);
    int waited;
    drain(40000);
    saved_abandon_percent = abandon_percent;
    abandon_percent = 0;
    vc = $urandom_range(VCS - 1);
    for (int v = 0; v < VCS; v++) sink_stalled[v] = 1'b1;
    base_committed = rows_committed[vc];
    forced_length[vc].push_back(OUTPUT_FIFO_BEATS * ROW_BYTES);
    forced_length[vc].push_back(4 * FRAME_ROWS * ROW_BYTES);
    only_vc = vc;
    sender_enable = 1'b1;
    waited = 0;
    while (!(packet_open[vc] && rows_committed[vc] > base_committed + OUTPUT_FIFO_BEATS)) begin
      @(posedge link_clk);
      waited++;
      if (waited > 20000) fail($sformatf("VC %0d did not store the first frame", vc));
    end
    sender_enable = 1'b0;
    sender_pause  = 1'b1;
  endtask

  // Damage the sideband of a packet's last row and of the next packet's first row
  // With flush set, a word of the first packet's second row is damaged too,
  // so that both boundary rows meet the flush while the user stalls.
  task automatic boundary_damage(bit flush);
    int vc;
    int first_row;
    int first_rows;
    int second_row;
    int found;
    int flushed_to;
    int base_read;
    int base_committed;
    packet_t first;
    packet_t second;

    // Send a packet that fills the output FIFO, then the two packets to damage
    store_behind_full_fifo(2, 5, "take the boundary case packets", vc, base_read, base_committed);
    found = 0;
    foreach (expected[vc][i]) begin
      if (!found && i + 2 < expected[vc].size() && expected[vc][i].first_row == base_committed) begin
        first  = expected[vc][i+1];
        second = expected[vc][i+2];
        found  = 1;
      end
    end
    if (!found) fail($sformatf("VC %0d boundary case packets not in the model", vc));
    first_row  = first.first_row;
    first_rows = packet_rows(first);
    second_row = second.first_row;

    // Damage the rows and cut both packets where the model expects it
    damage_row(vc, first_row + first_rows - 1, LANES);
    damage_row(vc, second_row, LANES);
    if (flush) begin
      damage_row(vc, first_row + 1, $urandom_range(LANES - 1));
      if (!cut_packet(vc, first_row + 1)) fail("boundary case could not cut the first packet");
    end else begin
      if (!cut_packet(vc, first_row + first_rows - 1)) begin
        fail("boundary case could not cut the first packet");
      end
    end
    if (!cut_packet(vc, second_row)) fail("boundary case could not cut the second packet");
    $display("boundary damage VC %0d: packets %0d and %0d, rows %0d and %0d, flush %0b", vc,
             first.id, second.id, first_row + first_rows - 1, second_row, flush);

    // Let the user take rows until the first damaged row is read, then stall
    if (flush) begin
      sink_stalled[vc] = 1'b0;
      while (rows_read(vc) <= first_row + 1) @(posedge user_clk);
      sink_stalled[vc] = 1'b1;
      repeat (600) @(posedge user_clk);
      flushed_to = rows_read(vc);
      if (flushed_to < second_row) begin
        fail($sformatf(
             "flush stopped at row %0d while the user stalls, packet ends at %0d",
             flushed_to,
             second_row
             ));
      end
    end
    drain(40000);
  endtask

  // Damage a packet while the user stalls, then reset before its error end is taken
  // The error end counts in EDAC_FAIL when it is made, so the reset must not
  // count that packet in DROP_RX_RESET.
  task automatic edac_then_reset(bit user_domain);
    int vc;
    int base_read;
    int base_committed;
    int popped_base;
    int damaged_row;
    bit found;
    packet_t damaged;

    // Fill the output FIFO with one packet, then store the packet to damage and one more
    store_behind_full_fifo(3, 6, "store the damage case packets", vc, base_read, base_committed);
    found = 1'b0;
    foreach (expected[vc][i]) begin
      if (!found && i + 2 < expected[vc].size() && expected[vc][i].first_row == base_committed) begin
        damaged = expected[vc][i+1];
        found   = 1'b1;
      end
    end
    if (!found) fail($sformatf("VC %0d damage case packets not in the model", vc));

    // Damage the second row of the middle packet
    damaged_row = damaged.first_row + 1;
    damage_row(vc, damaged_row, $urandom_range(LANES));
    if (!cut_packet(vc, damaged_row)) fail("damage case could not cut its packet");

    // Take a few beats of the first packet so that the damaged row is read, then stall
    popped_base = popped_rows[vc];
    sink_stalled[vc] = 1'b0;
    while (popped_rows[vc] < popped_base + 2) @(posedge user_clk);
    sink_stalled[vc] = 1'b1;
    repeat (200) @(posedge user_clk);
    if (rows_read(vc) <= damaged_row) fail($sformatf("VC %0d damaged row not read", vc));
    if (seen_fail != injected_uncorrectable) begin
      fail($sformatf(
           "%0d rows counted uncorrectable, %0d injected", seen_fail, injected_uncorrectable));
    end
    found = 1'b0;
    foreach (expected[vc][i]) if (expected[vc][i].id == damaged.id) found = 1'b1;
    if (!found) fail($sformatf("VC %0d error end taken before the reset", vc));

    // Reset one domain with the error end still in the output FIFO
    reset_domain(user_domain, vc);
    for (int v = 0; v < VCS; v++) sink_stalled[v] = 1'b0;
    $display("uncorrectable row then %s reset: VC %0d packet %0d cut at row %0d",
             user_domain ? "user domain" : "link domain", vc, damaged.id, damaged_row);
    check_drops($sformatf("uncorrectable row then %s reset", user_domain ? "user" : "link"));
    drain(40000);
  endtask

  // Reset one domain and count what it empties
  // The model takes one packet of taken_vc out of the count, for an error
  // end made at an uncorrectable row and not yet taken. With at_once set the
  // reset starts at the next clock edge.
  task automatic reset_domain(bit user_domain, int taken_vc, bit at_once = 1'b0);
    if (user_domain) begin
      @(posedge user_clk);
      user_rst_n <= 1'b0;
      for (int v = 0; v < VCS; v++) skippable_below[v] = next_id[v];
      #0;
      model_user_reset(taken_vc);
      repeat (4 + $urandom_range(40)) @(posedge user_clk);
      user_rst_n <= 1'b1;
      wait_open(4000);
    end else begin
      pulse_link_reset(at_once);
      wait (!u_dut.user_open);
      @(posedge user_clk);
      model_link_reset(taken_vc, 1'b0);
      wait_open(4000);
    end
  endtask

  // Reset the link domain between frames and restart the far end
  task automatic pulse_link_reset(bit at_once = 1'b0);
    sender_pause = 1'b1;
    if (!at_once) begin
      do @(posedge link_clk); while (send_busy);
    end
    @(posedge link_clk);
    credit_check_hold = 40;
    link_rst_n <= 1'b0;
    for (int v = 0; v < VCS; v++) begin
      skippable_below[v] = next_id[v];
      packet_open[v] = 1'b0;
      rows_sent[v] = '0;
      rows_committed[v] = 0;
      injected_rows[v].delete();
      own_end_rows[v].delete();
    end
    repeat (4 + $urandom_range(20)) @(posedge link_clk);
    link_rst_n <= 1'b1;
    sender_pause = 1'b0;
  endtask

  // End a stored packet with the receiver's error end, then reset one domain
  // The receiver counts that packet in DROP_RX_RESET when it writes the
  // error end row, so the reset must not count it again. With damaged set,
  // the packet's first row is uncorrectable and read before the error end
  // row arrives, so the discard drops that row, and one more packet is
  // stored and lost to the reset. With early set as well, the reset follows
  // the error end row at once, before the discard can reach it, where the
  // buffer counts one packet fewer on the VC but never fewer than zero.
  task automatic own_end_then_reset(bit user_domain, bit damaged, bit early);
    int vc;
    int base_committed;
    int popped_base;
    int waited;
    int first_row;
    int expected_before;
    int saved_abandon_percent;

    // Fill the output FIFO with one packet, then store the first frame of a long one
    // No other error end may close the long packet first.
    store_first_frame_behind_full_fifo(vc, base_committed, saved_abandon_percent);
    do @(posedge link_clk); while (send_busy);
    if (!packet_open[vc]) fail($sformatf("VC %0d packet closed before its error end", vc));
    first_row = rows_committed[vc] - packet_sent_rows[vc];

    // Damage the packet's first row and let the user take the FIFO and the error end
    if (damaged) begin
      damage_row(vc, first_row, $urandom_range(LANES));
      if (!cut_packet(vc, first_row)) fail("own end case could not cut its packet");
      popped_base = popped_rows[vc];
      sink_stalled[vc] = 1'b0;
      waited = 0;
      while (popped_rows[vc] < popped_base + OUTPUT_FIFO_BEATS + 1) begin
        @(posedge user_clk);
        waited++;
        if (waited > 20000) fail($sformatf("VC %0d error end at the damaged row not taken", vc));
      end
      sink_stalled[vc] = 1'b1;
      repeat (100) @(posedge user_clk);
    end

    // End the packet as the receiver does, with the sender held
    abandon(vc);
    if (!early) repeat (100) @(posedge user_clk);
    if (damaged && !early && rows_read(vc) != rows_committed[vc]) begin
      fail($sformatf("VC %0d discard stopped at row %0d of %0d", vc, rows_read(vc),
                     rows_committed[vc]));
    end

    // Store one more packet that the reset will lose
    if (damaged && !early) begin
      base_committed = rows_committed[vc];
      forced_length[vc].push_back(ROW_BYTES + 1);
      sender_enable = 1'b1;
      sender_pause  = 1'b0;
      waited = 0;
      while (rows_committed[vc] < base_committed + 2 || packet_open[vc]) begin
        @(posedge link_clk);
        waited++;
        if (waited > 20000) fail($sformatf("VC %0d did not store the packet after", vc));
      end
      sender_enable = 1'b0;
      sender_pause  = 1'b1;
      do @(posedge link_clk); while (send_busy);
    end
    only_vc = -1;
    sender_pause = 1'b0;
    abandon_percent = saved_abandon_percent;

    expected_before = expected_rx_drops;
    below_zero_seen = 1'b0;
    reset_domain(user_domain, -1, early);
    repeat (10) @(posedge link_clk);
    if (early && !below_zero_seen) begin
      fail($sformatf("VC %0d discard reached the error end before the reset", vc));
    end
    for (int v = 0; v < VCS; v++) sink_stalled[v] = 1'b0;
    $display("receiver's error end then %s reset: VC %0d, first row %0d, damaged %0b, early %0b, %0d drops expected",
             user_domain ? "user domain" : "link domain", vc, first_row, damaged, early,
             expected_rx_drops - expected_before);
    check_drops($sformatf("receiver's error end then %s reset, damaged %0b, early %0b",
                          user_domain ? "user" : "link", damaged, early));
    drain(40000);
  endtask

  // Damage the sideband of the receiver's error end row, then reset one domain
  // The buffer takes that row for an uncorrectable row of its own packet and
  // cannot tell that the receiver counted the packet, so the reset counts
  // one packet fewer on the VC, here the one packet stored after it.
  task automatic damaged_own_end_then_reset(bit user_domain);
    int vc;
    int base_committed;
    int popped_base;
    int waited;
    int end_row;
    int expected_before;
    int saved_abandon_percent;

    // Fill the output FIFO with one packet, then store the first frame of a long one
    store_first_frame_behind_full_fifo(vc, base_committed, saved_abandon_percent);
    do @(posedge link_clk); while (send_busy);
    if (!packet_open[vc]) fail($sformatf("VC %0d packet closed before its error end", vc));

    // End the packet as the receiver does and damage that row's sideband
    end_row = rows_committed[vc];
    abandon(vc);
    damage_row(vc, end_row, LANES);

    // Take everything up to the error end beat, then store one more packet
    popped_base = popped_rows[vc];
    sink_stalled[vc] = 1'b0;
    waited = 0;
    while (popped_rows[vc] < popped_base + (end_row - base_committed) + 1) begin
      @(posedge user_clk);
      waited++;
      if (waited > 20000) fail($sformatf("VC %0d error end beat not taken", vc));
    end
    sink_stalled[vc] = 1'b1;
    base_committed = rows_committed[vc];
    forced_length[vc].push_back(ROW_BYTES + 1);
    sender_enable = 1'b1;
    sender_pause  = 1'b0;
    waited = 0;
    while (rows_committed[vc] < base_committed + 2 || packet_open[vc]) begin
      @(posedge link_clk);
      waited++;
      if (waited > 20000) fail($sformatf("VC %0d did not store the packet after", vc));
    end
    sender_enable = 1'b0;
    sender_pause  = 1'b1;
    do @(posedge link_clk); while (send_busy);
    only_vc = -1;
    sender_pause = 1'b0;
    abandon_percent = saved_abandon_percent;

    // The reset counts one packet fewer than the model's
    expected_before = expected_rx_drops;
    reset_domain(user_domain, -1);
    if (expected_rx_drops - expected_before != 1) begin
      fail($sformatf("damaged error end case expects %0d drops, not one",
                     expected_rx_drops - expected_before));
    end
    expected_rx_drops--;
    for (int v = 0; v < VCS; v++) sink_stalled[v] = 1'b0;
    $display("damaged error end row then %s reset: VC %0d row %0d, no drop expected",
             user_domain ? "user domain" : "link domain", vc, end_row);
    check_drops($sformatf("damaged error end row then %s reset", user_domain ? "user" : "link"));
    drain(40000);
  endtask

  // Count what a reset of the user domain empties
  // The packet open at the reset waits for its end, because an error end of
  // the receiver would show that the receiver counted it.
  function automatic void model_user_reset(int taken_vc);
    for (int v = 0; v < VCS; v++) begin
      if (open_counted[v]) begin
        outstanding[v]--;
        deferred[v] = 1'b1;
      end
      open_counted[v] = 1'b0;
      stray_ends[v].delete();
      if (trace)
        $display("%0t user reset VC %0d: %0d outstanding, open packet deferred %0b", $time, v,
                 outstanding[v], deferred[v]);
      expected_rx_drops += outstanding[v] - ((v == taken_vc) ? 1 : 0);
      outstanding[v] = 0;
      emptying_model[v] = 1'b1;
    end
  endfunction

  // Count what a reset of the link domain empties
  // The packet partly taken at its port ends with an error end beat later,
  // which closes a packet counted here unless the receiver had ended it.
  // With again set, a packet partly taken before the previous reset and not
  // taken since was counted by that reset.
  function automatic void model_link_reset(int taken_vc, bit again);
    for (int v = 0; v < VCS; v++) begin
      expected_rx_drops += outstanding[v] - ((v == taken_vc) ? 1 : 0) -
          ((again && partial[v].size() != 0) ? 1 : 0);
      outstanding[v] = (partial[v].size() != 0 && !(expected[v].size() != 0 && expected[v][0].own_end)) ? 1 : 0;
      open_counted[v] = 1'b0;
      deferred[v] = 1'b0;
      stray_ends[v].delete();
    end
  endfunction

  // Wait until every packet has come out and all credit is back
  task automatic drain(int limit);
    int waited;
    sender_enable = 1'b0;
    for (int vc = 0; vc < VCS; vc++) sink_stalled[vc] = 1'b0;
    waited = 0;
    forever begin
      bit busy;
      @(posedge link_clk);
      busy = send_busy;
      for (int vc = 0; vc < VCS; vc++) begin
        foreach (expected[vc][i]) if (expected[vc][i].id >= skippable_below[vc]) busy = 1'b1;
        if (credit_left(vc) != 12'(REGION_ROWS - 1)) busy = 1'b1;
        if (rx_tvalid[vc] || partial[vc].size() != 0) busy = 1'b1;
      end
      if (!busy) break;
      waited++;
      if (waited > limit) begin
        for (int vc = 0; vc < VCS; vc++) begin
          $display("  VC %0d: %0d packets waiting, credit %0d of %0d", vc, expected[vc].size(),
                   credit_left(vc), REGION_ROWS - 1);
        end
        fail("packets or credit not returned");
      end
    end
    for (int vc = 0; vc < VCS; vc++) begin
      lost_packets += expected[vc].size();
      expected[vc].delete();
      cut_pending[vc] = 1'b0;
    end
  endtask

  // Compare the drops counted so far once the last count has drained
  task automatic check_drops(string phase);
    repeat (700) @(posedge link_clk);
    if (seen_rx_drops != expected_rx_drops) begin
      fail($sformatf("%s: %0d packets counted in DROP_RX_RESET, expected %0d", phase, seen_rx_drops,
                     expected_rx_drops));
    end
  endtask

  task automatic run_traffic(int cycles, int errors_per_thousand);
    sender_enable = 1'b1;
    for (int c = 0; c < cycles; c++) begin
      @(posedge user_clk);
      if ($urandom_range(999) < errors_per_thousand) inject(1'b0, 1'b0);
      if ($urandom_range(999) < errors_per_thousand) inject(1'b1, $urandom_range(2) == 0);
      for (int vc = 0; vc < VCS; vc++) begin
        if ($urandom_range(299) == 0) sink_stalled[vc] = !sink_stalled[vc];
      end
    end
    for (int vc = 0; vc < VCS; vc++) sink_stalled[vc] = 1'b0;
  endtask

  task automatic wait_open(int limit);
    for (int c = 0; c < limit; c++) begin
      @(posedge user_clk);
      if (u_dut.user_open) return;
    end
    fail("ports did not open");
  endtask

  // Stall every sink and send short packets until the regions are full
  task automatic fill_behind_stalled_sinks();
    drain(40000);
    for (int vc = 0; vc < VCS; vc++) sink_stalled[vc] = 1'b1;
    short_packets = 1'b1;
    sender_enable = 1'b1;
    repeat (REGION_ROWS * VCS * 2 + 200) @(posedge link_clk);
    sender_enable = 1'b0;
    short_packets = 1'b0;
  endtask

  // Hooks of the shared user reset
  function automatic void user_reset_asserted();
  endfunction

  task automatic user_reset_released();
    @(posedge user_clk);
  endtask

  `include "tb_vc_user_reset.svh"

  string mode;
  int seed;
  bit trace;

  initial begin
    seed = 1;
    mode = "traffic";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("mode=%s", mode));
    void'($urandom(seed));
    trace = $test$plusargs("trace");
    $display("vc_rx_buf: LANES=%0d VCS=%0d RX_FRAMES=%0d region %0d rows, mode %s, seed %0d",
             LANES, VCS, RX_FRAMES, REGION_ROWS, mode, seed);
    rx_tready = '0;
    sender_enable = 1'b0;
    sender_pause = 1'b0;
    rewind_percent = 10;
    abandon_percent = 3;
    free_percent = 5;
    gap_percent = 10;
    for (int vc = 0; vc < VCS; vc++) begin
      ready_percent[vc] = 50 + 15 * vc;
      rows_sent[vc] = '0;
      sink_stalled[vc] = 1'b0;
    end

    count_drops = 1'b1;
    repeat (6) @(posedge link_clk);
    link_rst_n = 1'b1;
    @(posedge user_clk);
    user_rst_n = 1'b1;
    wait_open(200);
    @(posedge link_clk);
    for (int vc = 0; vc < VCS; vc++) begin
      if (credit_left(vc) != 12'(REGION_ROWS - 1))
        fail("first credit limit is not the region less one");
    end
    $display("ports open, credit %0d rows per VC", REGION_ROWS - 1);

    // Random traffic with commits, rewinds, stalls and errors
    run_traffic(8000, 6);
    drain(40000);
    $display("random traffic: %0d packets, %0d cut, credit back", delivered_packets, cut_packets);

    // Flush on uncorrectable rows while the user stalls
    for (int i = 0; i < 6; i++) begin
      for (int vc = 0; vc < VCS; vc++) sink_stalled[vc] = 1'b1;
      sender_enable = 1'b1;
      repeat (400) @(posedge user_clk);
      sender_enable = 1'b0;
      repeat (100) @(posedge user_clk);
      for (int j = 0; j < 4; j++) inject(1'b1, j[0]);
      repeat (200) @(posedge user_clk);
      for (int vc = 0; vc < VCS; vc++) sink_stalled[vc] = 1'b0;
      drain(40000);
    end
    // Damage packet boundaries, alone and inside a flush
    for (int i = 0; i < 4; i++) boundary_damage(i[0]);
    $display("boundary damage: %0d packets, %0d cut", delivered_packets, cut_packets);

    if (seen_fail != injected_uncorrectable) begin
      fail($sformatf(
           "%0d rows counted uncorrectable, %0d injected", seen_fail, injected_uncorrectable));
    end
    if (seen_correct != injected_correctable) begin
      fail($sformatf("%0d rows counted corrected, %0d injected", seen_correct, injected_correctable
           ));
    end
    $display("error flushes: %0d corrected, %0d uncorrectable rows, %0d packets cut", seen_correct,
             seen_fail, cut_packets);

    if (mode == "link_reset" || mode == "all") begin
      // Link reset with rows held by a stalled user
      for (int i = 0; i < 3; i++) begin
        int held[VCS];
        int committed_base[VCS];
        int popped_base[VCS];
        for (int vc = 0; vc < VCS; vc++) begin
          committed_base[vc] = rows_committed[vc];
          popped_base[vc] = popped_rows[vc];
        end
        // Fill the regions with the sinks stalled, error ends of the receiver among the packets
        for (int vc = 0; vc < VCS; vc++) sink_stalled[vc] = 1'b1;
        sender_enable = 1'b1;
        repeat (300 + $urandom_range(300)) @(posedge user_clk);
        sender_enable = 1'b0;
        sender_pause  = 1'b1;
        do @(posedge link_clk); while (send_busy);
        repeat (100) @(posedge link_clk);
        @(posedge link_clk);
        credit_check_hold = 4;
        link_reset <= 1'b1;
        @(posedge link_clk);
        link_reset <= 1'b0;
        for (int vc = 0; vc < VCS; vc++) begin
          int unread;
          unread = (rows_committed[vc] - committed_base[vc]) - (popped_rows[vc] - popped_base[vc]);
          held[vc] = unread - ((unread < OUTPUT_FIFO_BEATS) ? unread : OUTPUT_FIFO_BEATS);
          rows_sent[vc] = '0;
        end
        // The receiver ends every open packet with an error end row
        for (int vc = 0; vc < VCS; vc++) begin
          if (packet_open[vc] && !discard_continuation[vc]) begin
            abandon(vc);
            held[vc]++;
          end
        end
        // The first limit is the region less one less the rows held, or zero when they fill it
        repeat (4) @(posedge link_clk);
        for (int vc = 0; vc < VCS; vc++) begin
          int first_limit;
          first_limit = (held[vc] < REGION_ROWS) ? REGION_ROWS - 1 - held[vc] : 0;
          if (credit_limit[vc] != 12'(first_limit)) begin
            fail($sformatf(
                 "VC %0d limit %0d after link reset, expected %0d with %0d rows held",
                 vc,
                 credit_limit[vc],
                 first_limit,
                 held[vc]
                 ));
          end
        end
        sender_pause = 1'b0;
        $display("link reset %0d: limits re-based with rows held", i);
        check_drops($sformatf("link reset pulse %0d", i));
        drain(40000);
      end
    end

    if (seen_fail != injected_uncorrectable || seen_correct != injected_correctable) begin
      fail("EDAC counts differ from the injected errors");
    end

    if (mode == "user_reset" || mode == "all") begin
      // Reset of the user domain alone, the link keeps sending
      for (int i = 0; i < 3; i++) begin
        int emptied_before[VCS];
        for (int vc = 0; vc < VCS; vc++) emptied_before[vc] = emptied_count[vc];
        run_traffic(600 + $urandom_range(600), 0);
        sender_enable = 1'b1;
        @(posedge user_clk);
        user_rst_n <= 1'b0;
        for (int vc = 0; vc < VCS; vc++) skippable_below[vc] = next_id[vc];
        // Every packet stored and not taken in full is emptied, and so is
        // every packet stored until the VC is re-based
        #0;
        model_user_reset(-1);
        repeat (4 + $urandom_range(
            40
        )) begin
          @(posedge user_clk);
          if (rx_tvalid != '0) fail("receive port valid during its reset");
        end
        user_rst_n <= 1'b1;
        @(posedge user_clk);
        if (rx_tvalid != '0) fail("receive port valid in the first cycle after reset");
        wait_open(4000);
        for (int vc = 0; vc < VCS; vc++) begin
          if (emptied_count[vc] != emptied_before[vc] + 1)
            fail($sformatf("VC %0d not emptied once", vc));
        end
        $display("user reset %0d: buffers emptied, ports open again", i);
        check_drops($sformatf("user reset %0d", i));
      end
      drain(40000);
      $display("user domain resets: %0d packets, %0d lost, credit back", delivered_packets,
               lost_packets);
    end

    if (mode == "link_rst" || mode == "all") begin
      // Reset of the link domain alone, between frames but inside packets
      for (int i = 0; i < 3; i++) begin
        run_traffic(600 + $urandom_range(600), 0);
        // Hold complete packets in a stalled buffer for the first reset
        if (i == 0) begin
          for (int vc = 0; vc < VCS; vc++) sink_stalled[vc] = 1'b1;
          repeat (300) @(posedge user_clk);
        end
        sender_pause = 1'b1;
        do @(posedge link_clk); while (send_busy);
        @(posedge link_clk);
        credit_check_hold = 40;
        link_rst_n <= 1'b0;
        for (int vc = 0; vc < VCS; vc++) begin
          skippable_below[vc] = next_id[vc];
          packet_open[vc] = 1'b0;
          rows_sent[vc] = '0;
          rows_committed[vc] = 0;
          injected_rows[vc].delete();
          own_end_rows[vc].delete();
        end
        repeat (4 + $urandom_range(20)) @(posedge link_clk);
        link_rst_n <= 1'b1;
        sender_pause = 1'b0;
        wait (!u_dut.user_open);

        // Every packet stored and not taken in full counts
        // The one partly taken at its port ends with an error end beat later,
        // which closes a packet counted here.
        @(posedge user_clk);
        begin
          automatic int cut = 0;
          automatic int emptied = 0;
          for (int vc = 0; vc < VCS; vc++) begin
            if (partial[vc].size() != 0) cut++;
            emptied += outstanding[vc];
          end
          model_link_reset(-1, 1'b0);
          wait_open(4000);
          for (int vc = 0; vc < VCS; vc++) sink_stalled[vc] = 1'b0;
          $display("link reset %0d: ports open again, %0d packets emptied, %0d cut at their ports",
                   i, emptied, cut);
          check_drops($sformatf("link reset %0d", i));
        end
      end
      drain(40000);
      $display("link domain resets: %0d packets, %0d cut, %0d lost", delivered_packets,
               cut_packets, lost_packets);
    end

    if (mode == "edac_reset" || mode == "all") begin
      // Uncorrectable row while the user stalls, then a reset of either domain
      for (int i = 0; i < 4; i++) edac_then_reset(i[0]);
      $display("uncorrectable rows then resets: %0d packets counted in DROP_RX_RESET",
               seen_rx_drops);
    end

    if (mode == "own_end_reset" || mode == "all") begin
      // Receiver's error end not yet taken, then a reset of either domain
      for (int i = 0; i < 6; i++) own_end_then_reset(i[0], i >= 2, i >= 4);
      for (int i = 0; i < 2; i++) damaged_own_end_then_reset(i[0]);
      $display("receiver's error ends then resets: %0d packets counted in DROP_RX_RESET",
               seen_rx_drops);
    end

    if (mode == "link_rst_twice") begin
      // A second reset of the link domain while the counts of the first are
      // made, after the ports opened again, between the settle start and the
      // opening, and before the counts started. The sinks stall from before
      // the first reset to after the second, and short packets fill the
      // regions, so the counts take many cycles. The regions must hold more
      // packets than the link side settles in cycles, so this mode is not
      // part of the all mode, which runs with small regions too.
      for (int i = 0; i < 6; i++) begin
        automatic int when = i % 3;
        automatic int seen_before;
        automatic int expected_before;
        automatic int first_losses;
        automatic int second_losses;
        automatic int made_of_first;
        drain(40000);
        for (int vc = 0; vc < VCS; vc++) begin
          sink_stalled[vc] = 1'b1;
          forced_length[vc].push_back(4 * ROW_BYTES);
        end
        short_packets = 1'b1;
        sender_enable = 1'b1;
        repeat (REGION_ROWS * VCS * 6 + 200) @(posedge link_clk);
        sender_enable = 1'b0;
        short_packets = 1'b0;

        // Take the first beats of each VC's first packet, so that both resets cut it at its port
        for (int vc = 0; vc < VCS; vc++) begin
          automatic int popped_base = popped_rows[vc];
          sink_stalled[vc] = 1'b0;
          for (int c = 0; c < 4000 && popped_rows[vc] == popped_base; c++) @(posedge user_clk);
          sink_stalled[vc] = 1'b1;
          repeat (4) @(posedge user_clk);
          if (partial[vc].size() == 0) fail($sformatf("VC %0d has no packet cut at its port", vc));
        end

        seen_before = seen_rx_drops;
        expected_before = expected_rx_drops;
        pulse_link_reset();
        wait (!u_dut.user_open);
        @(posedge user_clk);
        model_link_reset(-1, 1'b0);
        first_losses = expected_rx_drops - expected_before;
        if (when == 0) begin
          wait_open(4000);
          repeat ($urandom_range(2)) @(posedge user_clk);
        end else if (when == 1) begin
          // The counts start at the settle start, a few cycles before the ports open
          for (int c = 0; c < 4000 && u_dut.drops_left_r == '0; c++) @(posedge link_clk);
          repeat ($urandom_range(3)) @(posedge link_clk);
          if (u_dut.user_open) fail("ports open before the second reset");
        end else if (u_dut.drops_left_r != '0) begin
          fail("counts of the first reset started before the second");
        end
        if (when != 2 && u_dut.drops_left_r == '0) begin
          fail($sformatf("counts of the first reset all made before the second (%0d lost, %0d counted)",
                         first_losses, seen_rx_drops - seen_before));
        end
        made_of_first = seen_rx_drops - seen_before;

        expected_before = expected_rx_drops;
        pulse_link_reset();
        wait (!u_dut.user_open);
        @(posedge user_clk);
        model_link_reset(-1, 1'b1);
        second_losses = expected_rx_drops - expected_before;
        wait_open(4000);
        for (int vc = 0; vc < VCS; vc++) sink_stalled[vc] = 1'b0;
        $display("second link reset %0s: first lost %0d, %0d counted before the second, second lost %0d",
                 when == 0 ? "after the ports opened" :
                 when == 1 ? "before the ports opened" : "before the counts started",
                 first_losses, made_of_first, second_losses);
        check_drops($sformatf("second link reset %0d", i));
      end
      drain(40000);
      $display("second link domain resets: %0d packets, %0d cut, %0d lost", delivered_packets,
               cut_packets, lost_packets);
    end

    if (mode == "link_then_user") begin
      // A reset of the user domain 2 to 30 link cycles after a reset of the
      // link domain ends, so that its edge falls before, in and after the
      // cycle in which the link side starts to settle, and then 1 to 3 link
      // cycles into it. The sinks stall from before the link reset and the
      // far end sends nothing after it, so the counts are those of the
      // link-domain reset alone.
      automatic int early_rounds = 0;
      automatic int near_rounds = 0;
      automatic int late_rounds = 0;
      for (int offset = 2; offset <= 30; offset++) begin
        automatic int seen_before;
        automatic int expected_before;
        automatic int from_settle;
        fill_behind_stalled_sinks();

        seen_before = seen_rx_drops;
        expected_before = expected_rx_drops;
        settle_times.delete();
        fork
          user_reset_after_link(offset);
        join_none
        pulse_link_reset();
        wait (!u_dut.user_open);
        @(posedge user_clk);
        model_link_reset(-1, 1'b0);
        wait (user_reset_done);
        wait_open(4000);
        from_settle = user_reset_from_settle();
        if (from_settle < -1) early_rounds++;
        else if (from_settle <= 1) near_rounds++;
        else late_rounds++;
        $display("user reset %0d link cycles after a link reset, %0d from the settle start: %0d packets emptied",
                 offset, from_settle, expected_rx_drops - expected_before);
        if (expected_rx_drops == expected_before) begin
          fail("the link reset emptied no packet, so the case was not reached");
        end
        check_drops($sformatf("user reset %0d link cycles after a link reset", offset));
        if (seen_rx_drops - seen_before != expected_rx_drops - expected_before) begin
          fail("counts of this round differ from its losses");
        end
        for (int vc = 0; vc < VCS; vc++) sink_stalled[vc] = 1'b0;
      end

      // Overlapping resets may count fewer packets than they lose, never more
      for (int offset = 1; offset <= 3; offset++) begin
        automatic int seen_before;
        automatic int expected_before;
        automatic int losses;
        automatic int made;
        fill_behind_stalled_sinks();
        seen_before = seen_rx_drops;
        expected_before = expected_rx_drops;
        fork
          user_reset_after_link(offset, 1'b1);
        join_none
        pulse_link_reset();
        wait (!u_dut.user_open);
        @(posedge user_clk);
        model_link_reset(-1, 1'b0);
        wait (user_reset_done);
        wait_open(4000);
        repeat (700) @(posedge link_clk);
        losses = expected_rx_drops - expected_before;
        made = seen_rx_drops - seen_before;
        $display("user reset %0d link cycles into a link reset: %0d packets emptied, %0d counted",
                 offset, losses, made);
        if (made > losses) fail($sformatf("overlapping resets counted %0d packets of %0d emptied",
                                          made, losses));
        expected_rx_drops = expected_before + made;
        for (int vc = 0; vc < VCS; vc++) sink_stalled[vc] = 1'b0;
      end
      drain(40000);
      $display("user resets after link resets: %0d before the settle start, %0d around it, %0d after",
               early_rounds, near_rounds, late_rounds);
      if (early_rounds == 0 || near_rounds == 0 || late_rounds == 0) begin
        fail("the user resets did not fall before, around and after the settle start");
      end
    end

    if (mode == "reopen_reset") begin
      // A second reset of the link domain 1 to 8 link cycles after the link
      // side opens again, five times over. The user side then raises its
      // offer while it may still see the offer of the first reset as taken,
      // after taking packet ends in the few cycles its ports were open.
      automatic int saved_gap_percent = gap_percent;
      automatic int saved_rewind_percent = rewind_percent;
      automatic int saved_ready[VCS];
      automatic int reached = 0;

      // Keep each frame to four link cycles, so the sender stops well within the settling time
      gap_percent = 0;
      rewind_percent = 0;
      for (int vc = 0; vc < VCS; vc++) saved_ready[vc] = ready_percent[vc];
      for (int round = 0; round < 40; round++) begin
        automatic int delay = 1 + round % 8;
        automatic int seen_before;
        automatic int expected_before;
        automatic int taken_before;
        automatic int taken;
        automatic int lost;
        drain(40000);
        for (int vc = 0; vc < VCS; vc++) ready_percent[vc] = 100;

        // Reset the link domain with the ports open, which offers the ends taken
        pulse_link_reset();
        wait (!u_dut.user_open);
        @(posedge user_clk);
        model_link_reset(-1, 1'b0);

        // Store one-row packets until the link side starts to settle
        short_packets = 1'b1;
        sender_enable = 1'b1;
        do @(posedge link_clk); while (!u_dut.link_settle_start);
        sender_enable = 1'b0;
        short_packets = 1'b0;
        do @(posedge link_clk); while (send_busy);
        if (u_dut.link_ack) fail("link side opened before the sender stopped");

        // Reset the link domain again a few cycles after it opens
        seen_before = seen_rx_drops;
        expected_before = expected_rx_drops;
        taken_before = delivered_packets;
        offer_while_taken = 1'b0;
        withdrawn_samples = 0;
        count_withdrawn = 1'b1;
        do @(negedge link_clk); while (!u_dut.link_ack);
        repeat (delay - 1) @(posedge link_clk);
        pulse_link_reset(1'b1);
        wait (!u_dut.user_open);
        @(posedge user_clk);
        taken = delivered_packets - taken_before;
        model_link_reset(-1, 1'b0);
        lost = expected_rx_drops - expected_before;
        wait_open(4000);
        check_drops($sformatf("link reset %0d link cycles after the opening", delay));
        if (seen_rx_drops - seen_before != lost) fail("counts of this round differ from its losses");
        if (offer_while_taken && taken != 0) reached++;
        $display("link reset %0d link cycles after the opening: %0d packets taken, %0d emptied, offer raised %s, last offer seen withdrawn at %0d link edges",
                 delay, taken, lost,
                 offer_while_taken ? "while the last read as taken" : "after the last read as withdrawn",
                 withdrawn_samples);
      end
      for (int vc = 0; vc < VCS; vc++) ready_percent[vc] = saved_ready[vc];
      gap_percent = saved_gap_percent;
      rewind_percent = saved_rewind_percent;
      drain(40000);
      $display("link resets at the opening: %0d rounds offered packet ends while the last offer read as taken",
               reached);
      if (reached == 0) begin
        fail("no offer of packet ends was raised while the last one read as taken");
      end
    end

    if (mode == "reset_overlap" || mode == "all") begin
      // Link domain reset while the user domain stays in reset
      // The user side keeps its read count through its own reset, so the
      // emptied buffer must not credit those rows a second time. The counts
      // of packets lost are not specified for overlapping resets and are not
      // checked here.
      count_drops = 1'b0;
      for (int i = 0; i < 2; i++) begin
        run_traffic(600 + $urandom_range(600), 0);
        sender_pause = 1'b1;
        do @(posedge link_clk); while (send_busy);
        @(posedge user_clk);
        user_rst_n <= 1'b0;
        for (int vc = 0; vc < VCS; vc++) skippable_below[vc] = next_id[vc];
        repeat (60) @(posedge user_clk);

        // Reset the link domain and clear the far end's state
        @(posedge link_clk);
        credit_check_hold = 40;
        link_rst_n <= 1'b0;
        for (int vc = 0; vc < VCS; vc++) begin
          packet_open[vc] = 1'b0;
          rows_sent[vc] = '0;
          rows_committed[vc] = 0;
          injected_rows[vc].delete();
          own_end_rows[vc].delete();
        end
        repeat (4 + $urandom_range(20)) @(posedge link_clk);
        link_rst_n <= 1'b1;

        // Check the limit every cycle while the user domain is still in reset
        for (int c = 0; c < 300; c++) begin
          @(posedge link_clk);
          for (int vc = 0; vc < VCS; vc++) begin
            if (credit_limit[vc] != 12'(REGION_ROWS - 1)) begin
              fail($sformatf(
                   "VC %0d limit %0d with the user domain in reset, expected %0d",
                   vc,
                   credit_limit[vc],
                   REGION_ROWS - 1
                   ));
            end
          end
          if (rx_tvalid != '0) fail("receive port valid during its reset");
        end

        // Release the user domain and check the limit once the ports open
        @(posedge user_clk);
        user_rst_n <= 1'b1;
        @(posedge user_clk);
        if (rx_tvalid != '0) fail("receive port valid in the first cycle after reset");
        wait_open(4000);
        @(posedge link_clk);
        for (int vc = 0; vc < VCS; vc++) begin
          if (credit_limit[vc] != 12'(REGION_ROWS - 1)) begin
            fail($sformatf(
                 "VC %0d limit %0d after both resets, expected %0d",
                 vc,
                 credit_limit[vc],
                 REGION_ROWS - 1
                 ));
          end
        end
        sender_pause = 1'b0;
        $display("overlapping resets %0d: limits exact, ports open again", i);
      end
      drain(40000);
      $display("overlapping resets: %0d packets, %0d cut, %0d lost", delivered_packets,
               cut_packets, lost_packets);
    end
    if (seen_rx_drops != expected_rx_drops) begin
      fail($sformatf(
           "%0d packets counted in DROP_RX_RESET, expected %0d",
           seen_rx_drops,
           expected_rx_drops
           ));
    end
    $display("%0d packets received, %0d cut, %0d lost to resets, %0d counted", delivered_packets,
             cut_packets, lost_packets, seen_rx_drops);
    $display("TEST PASSED");
    $finish;
  end

  // Rows taken out of the output FIFO by the user, from the model
  int popped_rows[VCS];

  always @(posedge user_clk) begin
    for (int vc = 0; vc < VCS; vc++) begin
      if (user_rst_n && rx_tvalid[vc] && rx_tready[vc]) popped_rows[vc]++;
    end
  end

  // Hold the design's assertions off until each domain has left reset, or has been held in it
  // for 16 cycles of its clock, because the flops start from random values
  initial begin
    $assertoff;
    fork
      for (int n = 0; n < 16 && link_rst_n !== 1'b1; n++) @(posedge link_clk);
      for (int n = 0; n < 16 && user_rst_n !== 1'b1; n++) @(posedge user_clk);
    join
    @(posedge link_clk);
    $asserton;
  end

endmodule
