// Transmit VC buffer unit test

`timescale 1ns / 1ps

module tb_vc_tx_buf #(
    parameter int LANES = 4,
    parameter int VCS = 4,
    parameter int TX_FRAMES = 4
);

  // Sizes restated from the specification
  localparam int ROW_BYTES = 4 * LANES;
  localparam int UNIT_ROWS = (64 + LANES - 1) / LANES;
  localparam int REGION_ROWS = TX_FRAMES * UNIT_ROWS;
  localparam int FRAME_WORDS_RAW = (32 * LANES < 64) ? 32 * LANES : 64;
  localparam int FRAME_ROWS = (FRAME_WORDS_RAW - FRAME_WORDS_RAW % LANES) / LANES;
  localparam int BYTES_BITS = $clog2(ROW_BYTES + 1);
  localparam int CYCLE_LIMIT = 400000;

  // RAM geometry, from the row layout and the two-port wrapper's documentation
  localparam int WORD_CODE_BITS = 39;
  localparam int SIDEBAND_BITS = $clog2(ROW_BYTES) + 2;
  localparam int SIDEBAND_CODE_BITS = ldg_pkg::secded_width(SIDEBAND_BITS);
  localparam int RAM_WORDS = VCS * REGION_ROWS;
  localparam int RAM_WIDTH = LANES * WORD_CODE_BITS + SIDEBAND_CODE_BITS;
  localparam bit MACRO = RAM_WORDS * RAM_WIDTH > 4096;
  localparam int MACRO_DEPTH = (RAM_WORDS <= 256) ? 256 : (RAM_WORDS <= 512) ? 512 : 1024;
  localparam int MACRO_ROWS = (RAM_WORDS + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int MACRO_COLUMNS = (RAM_WIDTH + 31) / 32;

  typedef enum {
    INJECT_NONE,
    INJECT_CORRECTABLE,
    INJECT_UNCORRECTABLE
  } inject_e;

  typedef struct {
    int id;
    int length;
    bit user;
    int first_row;
  } packet_t;

  // Clocks and resets
  logic user_clk = 1'b0;
  logic link_clk = 1'b0;
  logic user_rst_n = 1'b0;
  logic link_rst_n = 1'b0;

  always #5.208 user_clk = !user_clk;
  initial begin
    #1.7;
    forever #6.4 link_clk = !link_clk;
  end

  // DUT ports
  logic [VCS-1:0] tx_tvalid;
  logic [VCS-1:0] tx_tready;
  logic [VCS-1:0][LANES*32-1:0] tx_tdata;
  logic [VCS-1:0][LANES*4-1:0] tx_tkeep;
  logic [VCS-1:0] tx_tlast;
  logic [VCS-1:0] tx_tuser;
  logic link_reset;
  logic [5:0] frame_rows;
  logic [VCS-1:0] vc_ready;
  logic rd_en;
  logic [2:0] rd_vc;
  logic rd_last_ahead;
  logic rd_valid;
  logic [LANES-1:0][31:0] rd_data;
  logic rd_last;
  logic [BYTES_BITS-1:0] rd_bytes;
  logic rd_user_error;
  logic rd_corrected;
  logic rd_fail;
  logic rd_held_end;
  logic [VCS-1:0][ldg_pkg::DROP_COUNT_BITS-1:0] ends_acked;
  logic [VCS-1:0] drop_event;

  ldg_vc_tx_buf #(
      .LANES(LANES),
      .VCS(VCS),
      .TX_FRAMES(TX_FRAMES)
  ) u_dut (
      .i_user_clk     (user_clk),
      .i_user_rst_n   (user_rst_n),
      .i_link_clk     (link_clk),
      .i_link_rst_n   (link_rst_n),
      .i_tx_tvalid    (tx_tvalid),
      .o_tx_tready    (tx_tready),
      .i_tx_tdata     (tx_tdata),
      .i_tx_tkeep     (tx_tkeep),
      .i_tx_tlast     (tx_tlast),
      .i_tx_tuser     (tx_tuser),
      .i_link_reset   (link_reset),
      .i_frame_rows   (frame_rows),
      .o_vc_ready     (vc_ready),
      .i_rd_en        (rd_en),
      .i_rd_vc        (rd_vc),
      .o_rd_last_ahead(rd_last_ahead),
      .o_rd_valid     (rd_valid),
      .o_rd_data      (rd_data),
      .o_rd_last      (rd_last),
      .o_rd_bytes     (rd_bytes),
      .o_rd_user_error(rd_user_error),
      .o_rd_corrected (rd_corrected),
      .o_rd_fail      (rd_fail),
      .o_rd_held_end  (rd_held_end),
      .i_ends_acked   (ends_acked),
      .o_drop_event   (drop_event)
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
      if (link_reset_user_cycles >= 4 && tx_tready != '0) begin
        fail("port ready with the link domain in reset");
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
    mix = (vc * 32'h9E3779B1) ^ (id * 32'h85EBCA77) ^ (index * 32'hC2B2AE3D);
    mix ^= mix >> 15;
    mix *= 32'h2C1B3C6D;
    mix ^= mix >> 12;
    return mix[7:0];
  endfunction

  // Expected packets per VC, in the order accepted at the port
  packet_t expected[VCS][$];
  int skippable_below[VCS];
  int next_id[VCS];
  int rows_accepted[VCS];
  int delivered_packets;
  int lost_packets;
  int error_packets;
  int expected_drops;
  int seen_drops;
  int lost_by_vc[VCS];
  int corrected_rows;
  int failed_rows;
  int injected_correctable;
  int injected_uncorrectable;
  int stall_cycles;

  // Source, one packet generator per port
  bit source_enable[VCS];
  int source_gap_percent;
  int max_packet_bytes;
  int source_id[VCS];
  int source_length[VCS];
  bit source_user[VCS];
  int source_beat[VCS];
  bit source_active[VCS];
  bit source_dropping[VCS];
  bit short_packets;

  function automatic void new_packet(int vc);
    int kind;
    kind = $urandom_range(9);
    source_id[vc] = next_id[vc];
    next_id[vc]++;
    if (short_packets || kind < 3) source_length[vc] = $urandom_range(ROW_BYTES, 1);
    else if (kind < 5) source_length[vc] = ROW_BYTES * $urandom_range(FRAME_ROWS + 1, 1);
    else source_length[vc] = $urandom_range(max_packet_bytes, 1);
    source_user[vc]   = ($urandom_range(15) == 0);
    source_beat[vc]   = 0;
    source_active[vc] = 1'b1;
  endfunction

  // Build the next beat of a port into the next_* values
  logic [LANES*32-1:0] next_data;
  logic [LANES*4-1:0] next_keep;
  logic next_last;
  logic next_user;

  function automatic void build_beat(int vc);
    int beats;
    int remaining;
    beats = (source_length[vc] + ROW_BYTES - 1) / ROW_BYTES;
    for (int b = 0; b < ROW_BYTES; b++) begin
      next_data[8*b+:8] = packet_byte(vc, source_id[vc], source_beat[vc] * ROW_BYTES + b);
    end
    next_last = (source_beat[vc] == beats - 1);
    remaining = source_length[vc] - source_beat[vc] * ROW_BYTES;
    next_keep = $urandom;
    if (next_last) begin
      // Highest kept byte marks the end, lower bits are free
      next_keep = $urandom & ((1 << (remaining - 1)) - 1);
      if (remaining > 1 || $urandom_range(1)) next_keep[remaining-1] = 1'b1;
      if (remaining == 1 && !next_keep[0]) next_keep = '0;
    end
    next_user = next_last ? source_user[vc] : 1'($urandom_range(1));
  endfunction

  always @(posedge user_clk) begin
    for (int vc = 0; vc < VCS; vc++) begin
      if (!user_rst_n) begin
        // The port's own packet is abandoned with the reset of its domain
        tx_tvalid[vc] <= 1'b0;
        source_active[vc]   = 1'b0;
        source_dropping[vc] = 1'b0;
      end else begin
        if (tx_tvalid[vc] && tx_tready[vc]) begin
          if (source_beat[vc] == 0) begin
            expected[vc].push_back('{source_id[vc], source_length[vc], source_user[vc],
                                   rows_accepted[vc]});
          end
          if (trace && vc == 2) begin
            $display("%0t accept VC %0d id %0d beat %0d last %0b keep %h drop %0b open %0b", $time,
                     vc, source_id[vc], source_beat[vc], tx_tlast[vc], tx_tkeep[vc],
                     u_dut.u_write.drop_until_last_r[vc], u_dut.user_open);
          end
          if (!source_dropping[vc]) rows_accepted[vc]++;
          if (tx_tlast[vc]) source_dropping[vc] = 1'b0;
          source_beat[vc]++;
          if (tx_tlast[vc]) source_active[vc] = 1'b0;
          tx_tvalid[vc] <= 1'b0;
        end else if (tx_tvalid[vc] && !tx_tready[vc]) begin
          stall_cycles++;
        end
        if (!tx_tvalid[vc] || tx_tready[vc]) begin
          if (!source_active[vc] && source_enable[vc]) new_packet(vc);
          if (source_active[vc] && $urandom_range(99) >= source_gap_percent) begin
            build_beat(vc);
            tx_tdata[vc]  <= next_data;
            tx_tkeep[vc]  <= next_keep;
            tx_tlast[vc]  <= next_last;
            tx_tuser[vc]  <= next_user;
            tx_tvalid[vc] <= 1'b1;
          end
        end
      end
    end
  end

  // Framer model
  typedef struct {
    int vc;
    int row;
    bit dropped;
  } flight_t;

  flight_t flight[$];
  bit framer_enable;
  int framer_gap_percent;
  bit in_frame;
  int frame_vc;
  int frame_count;
  int next_row[VCS];
  int idle_wait;
  logic [7:0] partial[VCS][$];
  bit partial_open[VCS];
  int partial_first_row[VCS];
  inject_e injected[VCS][int];

  // Find the row after the packet that holds a given row
  function automatic int row_after_packet(int vc, int row);
    foreach (expected[vc][i]) begin
      if (row >= expected[vc][i].first_row &&
          row < expected[vc][i].first_row + (expected[vc][i].length + ROW_BYTES - 1) / ROW_BYTES) begin
        return expected[vc][i].first_row + (expected[vc][i].length + ROW_BYTES - 1) / ROW_BYTES;
      end
    end
    return -1;
  endfunction

  // Match a delivered packet to the expected head, skipping lost packets
  // A packet that ends with the user error flag is either a packet sent with
  // tuser or one cut by a reset of the user domain, which counts as a drop.
  typedef enum {
    END_GOOD,
    END_USER,
    END_FAIL
  } end_e;

  function automatic void deliver(int vc, end_e kind, int compare_bytes);
    packet_t head;
    bit whole;
    bit prefix;
    forever begin
      if (expected[vc].size() == 0) fail($sformatf("VC %0d delivered a packet nobody sent", vc));
      head   = expected[vc][0];
      prefix = (partial_first_row[vc] == head.first_row) && (compare_bytes <= head.length);
      for (int b = 0; b < compare_bytes && prefix; b++) begin
        if (partial[vc][b] != packet_byte(vc, head.id, b)) prefix = 1'b0;
      end
      whole = prefix && (partial[vc].size() == head.length) && (head.user == (kind == END_USER));
      if (kind == END_FAIL && prefix) break;
      if (kind != END_FAIL && whole) break;
      if (kind == END_USER && prefix) begin
        expected_drops++;
        break;
      end
      if (head.id < skippable_below[vc]) begin
        // Only a reset of the user domain loses a packet that later ones pass
        void'(expected[vc].pop_front());
        lost_packets++;
        lost_by_vc[vc]++;
        expected_drops++;
      end else begin
        foreach (expected[vc][i]) begin
          $display("  expected VC %0d id %0d length %0d first row %0d", vc, expected[vc][i].id,
                   expected[vc][i].length, expected[vc][i].first_row);
          if (i > 4) break;
        end
        $display("  delivered from row %0d, lost below id %0d", partial_first_row[vc],
                 skippable_below[vc]);
        fail($sformatf(
             "VC %0d packet %0d: delivered %0d bytes (%s), expected %0d bytes user %0b",
             vc,
             head.id,
             partial[vc].size(),
             kind.name(),
             head.length,
             head.user
             ));
      end
    end
    void'(expected[vc].pop_front());
    if (kind == END_FAIL || !whole) error_packets++;
    else delivered_packets++;
    partial[vc].delete();
    partial_open[vc] = 1'b0;
  endfunction

  // Take rows coming back two cycles after issue
  function automatic void take_row();
    flight_t row;
    if (rd_valid) begin
      if (flight.size() == 0) fail("row returned with nothing in flight");
      row = flight.pop_front();
      if (trace)
        $display(
            "%0t return VC %0d row %0d dropped %0b fail %0b corrected %0b last %0b",
            $time,
            row.vc,
            row.row,
            row.dropped,
            rd_fail,
            rd_corrected,
            rd_last
        );
      if (!row.dropped) begin
        inject_e kind;
        kind = injected[row.vc].exists(row.row) ? injected[row.vc][row.row] : INJECT_NONE;
        if (rd_corrected) corrected_rows++;
        if (rd_fail) failed_rows++;
        if (rd_fail != (kind == INJECT_UNCORRECTABLE)) begin
          fail($sformatf(
               "VC %0d row %0d: fail %0b, injected %s", row.vc, row.row, rd_fail, kind.name()));
        end
        if (rd_corrected != (kind == INJECT_CORRECTABLE)) begin
          fail($sformatf(
               "VC %0d row %0d: corrected %0b, injected %s",
               row.vc,
               row.row,
               rd_corrected,
               kind.name()
               ));
        end
        if (!partial_open[row.vc]) begin
          partial_open[row.vc] = 1'b1;
          partial_first_row[row.vc] = row.row;
        end

        // The last row of a packet waits for its frame to be acknowledged
        begin
          automatic bit held = (row_after_packet(row.vc, row.row) == row.row + 1);
          if (rd_held_end != held) begin
            fail($sformatf("VC %0d row %0d: held end %0b, expected %0b", row.vc, row.row,
                           rd_held_end, held));
          end
          if (held) unacked[row.vc]++;
        end
        if (rd_fail) begin
          // Rows issued after the failed one are dropped, as the framer does
          foreach (flight[i]) if (flight[i].vc == row.vc) flight[i].dropped = 1'b1;
          next_row[row.vc] = row_after_packet(row.vc, row.row);
          if (next_row[row.vc] < 0) fail("failed row outside every packet");
          deliver(row.vc, END_FAIL, partial[row.vc].size());
          if (in_frame && frame_vc == row.vc) begin
            in_frame  = 1'b0;
            idle_wait = 1;
          end
        end else begin
          if (!rd_last && rd_bytes != BYTES_BITS'(ROW_BYTES)) fail("row inside a packet not full");
          for (int b = 0; b < int'(rd_bytes); b++)
          partial[row.vc].push_back(rd_data[b/4][8*(b%4)+:8]);
          if (rd_last && rd_user_error) begin
            deliver(row.vc, END_USER, partial[row.vc].size());
          end else if (rd_last) begin
            deliver(row.vc, END_GOOD, partial[row.vc].size());
          end
        end
      end
    end
  endfunction

  // Issue reads like the framer: a frame of up to FRAME_ROWS rows of one VC
  always @(posedge link_clk) begin
    if (!link_rst_n) begin
      rd_en <= 1'b0;
      in_frame  = 1'b0;
      idle_wait = 1;
      flight.delete();
      for (int vc = 0; vc < VCS; vc++) begin
        partial[vc].delete();
        partial_open[vc] = 1'b0;
      end
    end else begin
      if (rd_en) begin
        flight.push_back('{int'(rd_vc), next_row[rd_vc], 1'b0});
        next_row[rd_vc]++;
        frame_count++;
        if (rd_last_ahead || frame_count == int'(frame_rows)) begin
          in_frame  = 1'b0;
          idle_wait = 1 + $urandom_range(framer_gap_percent / 20);
        end
      end
      if (trace && (rd_en || rd_valid)) begin
        $display("%0t issue %0b vc %0d ahead %0b unread %0d ready %b | ret %0b last %0b fail %0b",
                 $time, rd_en, rd_vc, rd_last_ahead, u_dut.u_read.unread[rd_vc], vc_ready,
                 rd_valid, rd_last, rd_fail);
      end
      take_row();
      rd_en <= 1'b0;
      link_reset <= 1'b0;
      if (link_reset_request) begin
        link_reset_request = 1'b0;
        link_reset <= 1'b1;
        cut_partly_sent();
        in_frame  = 1'b0;
        idle_wait = 2;
      end else if (in_frame) begin
        if ($urandom_range(99) >= framer_gap_percent) begin
          rd_en <= 1'b1;
          rd_vc <= 3'(frame_vc);
        end
      end else if (idle_wait > 0) begin
        idle_wait--;
      end else if (framer_enable && (vc_ready & window_open()) != '0) begin
        int pick;
        pick = $urandom_range(VCS - 1);
        while (!(vc_ready[pick] && window_open_vc(pick))) pick = (pick + 1) % VCS;
        in_frame = 1'b1;
        frame_vc = pick;
        frame_count = 0;
        rd_en <= 1'b1;
        rd_vc <= 3'(pick);
      end
    end
  end

  // Cut the packets the framer has partly sent
  // Rows in flight are dropped as the framer abandons its frame. A packet
  // with some rows issued is lost, and it counts as a drop when its last row
  // was not issued yet.
  bit link_reset_request;

  function automatic void cut_partly_sent();
    foreach (flight[i]) flight[i].dropped = 1'b1;
    for (int vc = 0; vc < VCS; vc++) begin
      packet_t head;
      int end_row;
      partial[vc].delete();
      partial_open[vc] = 1'b0;
      if (expected[vc].size() == 0) continue;
      head = expected[vc][0];
      end_row = head.first_row + (head.length + ROW_BYTES - 1) / ROW_BYTES;
      if (next_row[vc] > head.first_row) begin
        if (next_row[vc] < end_row) expected_drops++;
        void'(expected[vc].pop_front());
        lost_packets++;
        next_row[vc] = end_row;
      end
    end
  endfunction

  // Acknowledge packet ends like the retry layer
  // An end retires some random time after its row came back, and every end
  // held there retires at a link-reset pulse, where the retry layer counts it.
  // A strobe counts when the buffer samples it with its link domain out of
  // reset.
  // A reset of the link domain loses the ends still waiting.
  int unacked[VCS];
  int unacked_lost[VCS];
  int acking[VCS];
  int ack_percent;

  always @(posedge link_clk) begin
    for (int vc = 0; vc < VCS; vc++) begin
      if (link_rst_n) begin
        unacked[vc] -= acking[vc];
      end else begin
        unacked_lost[vc] += unacked[vc];
        unacked[vc] = 0;
      end
      acking[vc] = 0;
      if (link_rst_n && unacked[vc] != 0) begin
        if (link_reset) acking[vc] = unacked[vc];
        else if ($urandom_range(99) < ack_percent) acking[vc] = $urandom_range(unacked[vc], 1);
      end
      if (acking[vc] > 31) acking[vc] = 31;
      ends_acked[vc] <= 5'(acking[vc]);
    end
  end

  // Hold new frames of a VC whose packet ends fill the retry window
  // Only tests of many short packets turn this on. The others stay well
  // inside the window and keep their random sequence.
  bit window_model;

  function automatic bit window_open_vc(int vc);
    int ends;
    if (!window_model) return 1'b1;
    ends = unacked[vc];
    foreach (flight[i]) if (flight[i].vc == vc) ends++;
    return ends < ldg_pkg::RETRY_SLOTS;
  endfunction

  function automatic logic [VCS-1:0] window_open();
    for (int vc = 0; vc < VCS; vc++) window_open[vc] = window_open_vc(vc);
  endfunction

  // Count drop events
  always @(posedge link_clk) begin
    if (link_rst_n) seen_drops += $countones(drop_event);
    if (trace && link_rst_n && drop_event != 0) $display("%0t drop event %b", $time, drop_event);
  end

  // Inject errors into rows written but not yet read
  int inject_address;
  int inject_bits[2];
  int inject_count;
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

  task automatic inject(inject_e kind);
    int vc;
    int written;
    int low;
    int row;
    int position;
    vc = $urandom_range(VCS - 1);
    written = int'(u_dut.u_write.written_r[vc]);
    low = next_row[vc] + 4;
    if (written - 3 < low) return;
    row = $urandom_range(written - 3, low);
    if (injected[vc].exists(row)) return;
    inject_address = vc * REGION_ROWS + row % REGION_ROWS;
    position = $urandom_range(LANES);
    if (position == LANES) begin
      inject_bits[0] = LANES * WORD_CODE_BITS + $urandom_range(SIDEBAND_CODE_BITS - 1);
      inject_bits[1] = LANES * WORD_CODE_BITS + $urandom_range(SIDEBAND_CODE_BITS - 1);
    end else begin
      inject_bits[0] = position * WORD_CODE_BITS + $urandom_range(WORD_CODE_BITS - 1);
      inject_bits[1] = position * WORD_CODE_BITS + $urandom_range(WORD_CODE_BITS - 1);
    end
    if (kind == INJECT_UNCORRECTABLE && inject_bits[0] == inject_bits[1]) return;
    inject_count = (kind == INJECT_UNCORRECTABLE) ? 2 : 1;
    injected[vc][row] = kind;
    if (trace)
      $display(
          "%0t inject %s VC %0d row %0d (next %0d written %0d) bits %0d %0d",
          $time,
          kind.name(),
          vc,
          row,
          next_row[vc],
          written,
          inject_bits[0],
          inject_bits[1]
      );
    if (kind == INJECT_UNCORRECTABLE) injected_uncorrectable++;
    else injected_correctable++;
    ->inject_request;
    // Let the flip land before the next request reuses the address
    #0.01;
  endtask

  // Wait for every accepted packet to come out
  task automatic drain(int limit);
    int waited;
    waited = 0;
    for (int vc = 0; vc < VCS; vc++) source_enable[vc] = 1'b0;
    framer_enable = 1'b1;
    forever begin
      bit busy;
      @(posedge link_clk);
      busy = 1'b0;
      for (int vc = 0; vc < VCS; vc++) begin
        if (source_active[vc] || tx_tvalid[vc]) busy = 1'b1;
        foreach (expected[vc][i]) if (expected[vc][i].id >= skippable_below[vc]) busy = 1'b1;
        // Every row written, sent or discarded, must be free again
        if (u_dut.user_written[vc] != u_dut.user_retired[vc]) busy = 1'b1;
      end
      if (!busy && flight.size() == 0) begin
        // Packets still expected were lost to a reset of the user domain
        for (int vc = 0; vc < VCS; vc++) begin
          lost_packets += expected[vc].size();
          lost_by_vc[vc] += expected[vc].size();
          expected_drops += expected[vc].size();
          expected[vc].delete();
        end
        break;
      end
      waited++;
      if (waited > limit) begin
        for (int vc = 0; vc < VCS; vc++) begin
          $display(
              "  VC %0d: %0d packets waiting, source active %0b, ready %0b, %0d rows not freed",
              vc, expected[vc].size(), source_active[vc], vc_ready[vc],
              u_dut.user_written[vc] - u_dut.user_retired[vc]);
        end
        fail("packets not delivered");
      end
    end
  endtask

  // Compare the drops counted so far once the last count has drained
  task automatic check_drops(string phase);
    repeat (700) @(posedge link_clk);
    if (seen_drops != expected_drops) begin
      fail($sformatf("%s: %0d drop events, expected %0d", phase, seen_drops, expected_drops));
    end
  endtask

  // Mark everything accepted so far as possibly lost
  function automatic void allow_loss();
    for (int vc = 0; vc < VCS; vc++) begin
      skippable_below[vc] = next_id[vc];
    end
  endfunction

  // Start a new row numbering after a re-base
  function automatic void restart_rows();
    for (int vc = 0; vc < VCS; vc++) begin
      next_row[vc] = 0;
      rows_accepted[vc] = 0;
      injected[vc].delete();
      foreach (expected[vc][i]) expected[vc][i].first_row = -1000000;
    end
  endfunction

  task automatic run_traffic(int cycles, bit errors);
    for (int vc = 0; vc < VCS; vc++) source_enable[vc] = 1'b1;
    for (int c = 0; c < cycles; c++) begin
      @(posedge user_clk);
      if (errors && $urandom_range(199) == 0) inject(INJECT_CORRECTABLE);
      if (errors && $urandom_range(299) == 0) inject(INJECT_UNCORRECTABLE);
    end
  endtask

  task automatic wait_open(int limit);
    for (int c = 0; c < limit; c++) begin
      @(posedge user_clk);
      if (u_dut.user_open) return;
    end
    fail("ports did not open");
  endtask

  task automatic wait_rebase(int limit);
    for (int c = 0; c < limit; c++) begin
      @(posedge user_clk);
      if (u_dut.user_rebase) begin
        // Let the ports stay closed for a whole cycle first
        @(posedge user_clk);
        return;
      end
    end
    fail("no re-base after reset");
  endtask

  // Take the packets a reset of the link domain loses, once the buffer re-bases
  // Every accepted packet whose end frame was not acknowledged: those whose
  // last row had not come back to the framer, the one still open at its port
  // included, and those sent and waiting for their ACK.
  function automatic int take_link_losses();
    int losses;
    losses = 0;
    for (int vc = 0; vc < VCS; vc++) begin
      losses += expected[vc].size() + unacked_lost[vc];
      lost_packets += expected[vc].size();
      if (trace)
        $display("%0t expect %0d drops on VC %0d, %0d of them sent", $time,
                 expected[vc].size() + unacked_lost[vc], vc, unacked_lost[vc]);
      unacked_lost[vc] = 0;
      expected[vc].delete();
      if (source_active[vc] && source_beat[vc] != 0 && !source_dropping[vc]) begin
        source_dropping[vc] = 1'b1;
      end
    end
    return losses;
  endfunction

  // Reset the link domain for a few cycles and wait for the re-base
  // The drop events counted up to the reset are sampled between the edge that
  // asserts it and the first edge the buffer sees it at.
  task automatic reset_link_domain(output int seen_at_reset);
    @(posedge link_clk);
    link_rst_n <= 1'b0;
    @(negedge link_clk);
    seen_at_reset = seen_drops;
    repeat (4 + $urandom_range(20)) @(posedge link_clk);
    link_rst_n <= 1'b1;
    @(posedge user_clk);
    wait_rebase(2000);
    allow_loss();
  endtask

  // True while the buffer still has counts of a reset to make
  function automatic bit counts_pending();
    for (int vc = 0; vc < VCS; vc++) begin
      if (u_dut.u_read.drops_left_r[vc] != '0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Hooks of the shared user reset
  function automatic void user_reset_asserted();
    allow_loss();
  endfunction

  task automatic user_reset_released();
    wait_rebase(20000);
    restart_rows();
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
    $display("vc_tx_buf: LANES=%0d VCS=%0d TX_FRAMES=%0d region %0d rows, mode %s, seed %0d",
             LANES, VCS, TX_FRAMES, REGION_ROWS, mode, seed);
    tx_tvalid = '0;
    tx_tdata = '0;
    tx_tkeep = '0;
    tx_tlast = '0;
    tx_tuser = '0;
    link_reset = 1'b0;
    link_reset_request = 1'b0;
    window_model = 1'b0;
    short_packets = 1'b0;
    frame_rows = 6'(FRAME_ROWS);
    rd_vc = '0;
    framer_enable = 1'b1;
    framer_gap_percent = 10;
    ack_percent = 5;
    source_gap_percent = 20;
    max_packet_bytes = ROW_BYTES * FRAME_ROWS * 3;
    for (int vc = 0; vc < VCS; vc++) begin
      source_enable[vc]   = 1'b0;
      skippable_below[vc] = 0;
    end

    repeat (6) @(posedge link_clk);
    link_rst_n = 1'b1;
    @(posedge user_clk);
    user_rst_n = 1'b1;
    wait_open(200);
    $display("ports open after reset");

    // Random traffic with errors
    run_traffic(6000, 1'b1);
    drain(20000);
    $display("random traffic: %0d packets, %0d corrected, %0d failed rows", delivered_packets,
             corrected_rows, failed_rows);

    // Fill every region, then let the framer empty it
    framer_enable = 1'b0;
    run_traffic(REGION_ROWS * VCS * 3, 1'b0);
    if (stall_cycles == 0) fail("ports never stalled on a full region");
    for (int vc = 0; vc < VCS; vc++) begin
      if (tx_tready[vc]) fail($sformatf("VC %0d ready with its region full", vc));
    end
    $display("regions full, %0d stalled beat cycles", stall_cycles);
    framer_enable = 1'b1;
    run_traffic(3000, 1'b1);
    drain(20000);
    $display("refilled and drained: %0d packets", delivered_packets);

    if (mode == "link_reset" || mode == "all") begin
      // Link reset pulses in mid-traffic
      for (int i = 0; i < 8; i++) begin
        run_traffic(300 + $urandom_range(400), 1'b0);
        link_reset_request = 1'b1;
        @(posedge link_clk);
        @(posedge link_clk);
      end
      drain(20000);
      $display("link reset pulses: %0d packets, %0d cut", delivered_packets, lost_packets);
      check_drops("link reset pulses");
    end

    if (mode == "user_reset" || mode == "all") begin
      for (int i = 0; i < 3; i++) begin
        run_traffic(500 + $urandom_range(500), 1'b0);
        @(posedge user_clk);
        user_rst_n <= 1'b0;
        allow_loss();
        repeat (4 + $urandom_range(20)) @(posedge user_clk);
        if (tx_tready != '0) fail("port ready during its reset");
        user_rst_n <= 1'b1;
        @(posedge user_clk);
        if (tx_tready != '0) fail("port ready in the first cycle after reset");
        // The framer sends what was written and ends cut packets
        wait_rebase(20000);
        if (flight.size() != 0) fail("rows in flight at the re-base");
        restart_rows();
        wait_open(2000);
        $display("user reset %0d: ports open again", i);
      end
      drain(20000);
      $display("user domain resets: %0d packets, %0d lost, %0d ended in error", delivered_packets,
               lost_packets, error_packets);
      check_drops("user domain resets");

      // Whole packets held in a full buffer are sent after the reset, and only
      // the packet open at a port and up to three before it are lost
      for (int i = 0; i < 2; i++) begin
        automatic int delivered_before = delivered_packets;
        framer_enable = 1'b0;
        run_traffic(REGION_ROWS * VCS, 1'b0);
        for (int vc = 0; vc < VCS; vc++) lost_by_vc[vc] = 0;
        @(posedge user_clk);
        user_rst_n <= 1'b0;
        allow_loss();
        repeat (4 + $urandom_range(20)) @(posedge user_clk);
        user_rst_n <= 1'b1;
        framer_enable = 1'b1;
        wait_rebase(20000);
        restart_rows();
        wait_open(2000);
        drain(20000);
        for (int vc = 0; vc < VCS; vc++) begin
          if (lost_by_vc[vc] > 4) begin
            fail($sformatf("VC %0d lost %0d packets held at a user-domain reset", vc,
                           lost_by_vc[vc]));
          end
        end
        $display("user reset with full regions %0d: %0d packets sent after it", i,
                 delivered_packets - delivered_before);
        check_drops("user reset with full regions");
      end
    end

    if (mode == "link_rst" || mode == "all") begin
      for (int i = 0; i < 3; i++) begin
        automatic int drops_before = expected_drops;
        run_traffic(500 + $urandom_range(500), 1'b0);
        if (i != 1) begin
          // Reset pulse from the far end first, its discard still running
          link_reset_request = 1'b1;
          repeat (3 + $urandom_range(3)) @(posedge link_clk);
        end
        @(posedge link_clk);
        link_rst_n <= 1'b0;
        repeat (4 + $urandom_range(20)) @(posedge link_clk);
        link_rst_n <= 1'b1;
        @(posedge user_clk);
        // Ports close and the buffer empties. Every accepted packet whose end
        // frame was not acknowledged is dropped: those whose last row had not
        // come back to the framer, the one still open at its port included,
        // and those sent and waiting for their ACK.
        wait_rebase(2000);
        allow_loss();
        for (int vc = 0; vc < VCS; vc++) begin
          expected_drops += expected[vc].size() + unacked_lost[vc];
          lost_packets += expected[vc].size();
          if (trace)
            $display("%0t expect %0d drops on VC %0d, %0d of them sent", $time,
                     expected[vc].size() + unacked_lost[vc], vc, unacked_lost[vc]);
          unacked_lost[vc] = 0;
          expected[vc].delete();
          if (source_active[vc] && source_beat[vc] != 0 && !source_dropping[vc]) begin
            source_dropping[vc] = 1'b1;
          end
        end
        restart_rows();
        wait_open(2000);
        $display("link reset %0d: ports open again, %0d packets dropped", i,
                 expected_drops - drops_before);
        check_drops($sformatf("link reset %0d", i));
      end
      drain(20000);
      $display("link domain resets: %0d packets, %0d lost", delivered_packets, lost_packets);
    end

    if (mode == "link_rst_twice") begin
      // A second reset of the link domain while the counts of the first are
      // made, after the ports opened again, before they opened, and before
      // the counts started. Short packets fill the regions, so the counts
      // take many cycles.
      window_model  = 1'b1;
      short_packets = 1'b1;
      for (int i = 0; i < 6; i++) begin
        automatic int when = i % 3;
        automatic int first_losses;
        automatic int second_losses;
        automatic int seen_at_first;
        automatic int seen_at_second;
        automatic int made_of_first;
        automatic int made_after;
        automatic int expected_after;
        framer_enable = 1'b0;
        run_traffic(REGION_ROWS * VCS * 2, 1'b0);
        framer_enable = 1'b1;
        run_traffic(5 + $urandom_range(10), 1'b0);

        reset_link_domain(seen_at_first);
        first_losses = take_link_losses();
        restart_rows();
        if (when == 0) begin
          wait_open(2000);
          repeat (10 + $urandom_range(20)) @(posedge user_clk);
          if (!counts_pending()) fail("counts of the first reset all made before the second");
        end else if (when == 1) begin
          // The counts start when the link side settles, a few cycles before the ports open
          for (int c = 0; c < 2000 && !counts_pending(); c++) @(posedge link_clk);
          repeat ($urandom_range(3)) @(posedge link_clk);
          if (u_dut.user_open) fail("ports open before the second reset");
          if (!counts_pending()) fail("counts of the first reset all made before the second");
        end else begin
          if (counts_pending()) fail("counts of the first reset started before the second");
        end

        reset_link_domain(seen_at_second);
        made_of_first = seen_at_second - seen_at_first;
        second_losses = take_link_losses();
        restart_rows();
        wait_open(2000);
        repeat (700 + first_losses) @(posedge link_clk);
        made_after = seen_drops - seen_at_second;

        // Counts not made before the second reset are made after it
        expected_after = second_losses + first_losses - made_of_first;
        $display("second link reset %0s: first lost %0d, %0d counted before the second, second lost %0d, %0d counted after it",
                 when == 0 ? "after the ports opened" :
                 when == 1 ? "before the ports opened" : "before the counts started",
                 first_losses, made_of_first, second_losses, made_after);
        if (made_of_first > first_losses) fail("more counts of the first reset than it lost");
        if (made_after != expected_after) begin
          fail($sformatf("%0d counts after the second reset, expected %0d", made_after,
                         expected_after));
        end
        expected_drops += made_of_first + made_after;
      end
      short_packets = 1'b0;
      drain(20000);
      window_model = 1'b0;
      $display("second link domain resets: %0d packets, %0d lost", delivered_packets,
               lost_packets);
    end

    if (mode == "link_then_user") begin
      // A reset of the user domain 2 to 30 link cycles after a reset of the
      // link domain in mid-traffic ends, so that its edge falls before, in
      // and after the cycle in which the link side starts to settle, and then
      // 1 to 3 link cycles into it. The sources start no packet after the
      // link reset, so the user reset loses at most a packet that was waiting
      // at its port when the ports opened.
      automatic int early_rounds = 0;
      automatic int near_rounds = 0;
      automatic int late_rounds = 0;
      window_model  = 1'b1;
      short_packets = 1'b1;
      for (int offset = 2; offset <= 30; offset++) begin
        automatic int losses;
        automatic int seen_at_reset;
        automatic int drops_before;
        automatic int from_settle;
        framer_enable = 1'b0;
        run_traffic(REGION_ROWS * VCS * 2, 1'b0);
        framer_enable = 1'b1;
        run_traffic(5 + $urandom_range(10), 1'b0);
        for (int vc = 0; vc < VCS; vc++) source_enable[vc] = 1'b0;

        settle_times.delete();
        fork
          user_reset_after_link(offset);
        join_none
        drops_before = expected_drops;
        reset_link_domain(seen_at_reset);
        losses = take_link_losses();
        expected_drops += losses;
        restart_rows();
        wait (user_reset_done);
        wait_open(2000);
        drain(20000);
        from_settle = user_reset_from_settle();
        if (from_settle < -1) early_rounds++;
        else if (from_settle <= 1) near_rounds++;
        else late_rounds++;
        $display("user reset %0d link cycles after a link reset, %0d from the settle start: %0d lost to the link reset, %0d to the user reset",
                 offset, from_settle, losses, expected_drops - drops_before - losses);
        if (losses == 0) fail("the link reset lost no packet, so the case was not reached");
        check_drops($sformatf("user reset %0d link cycles after a link reset", offset));
      end

      // Overlapping resets may count fewer packets than they lose, never more
      for (int offset = 1; offset <= 3; offset++) begin
        automatic int losses;
        automatic int seen_at_reset;
        automatic int made;
        framer_enable = 1'b0;
        run_traffic(REGION_ROWS * VCS * 2, 1'b0);
        framer_enable = 1'b1;
        run_traffic(5 + $urandom_range(10), 1'b0);
        for (int vc = 0; vc < VCS; vc++) source_enable[vc] = 1'b0;
        fork
          user_reset_after_link(offset, 1'b1);
        join_none
        reset_link_domain(seen_at_reset);
        losses = take_link_losses();
        restart_rows();
        wait (user_reset_done);
        wait_open(2000);
        repeat (700) @(posedge link_clk);
        made = seen_drops - seen_at_reset;
        $display("user reset %0d link cycles into a link reset: %0d lost, %0d counted", offset,
                 losses, made);
        if (made > losses) fail($sformatf("overlapping resets counted %0d packets of %0d lost", made,
                                          losses));
        expected_drops += made;
        drain(20000);
      end
      short_packets = 1'b0;
      drain(20000);
      window_model = 1'b0;
      $display("user resets after link resets: %0d before the settle start, %0d around it, %0d after",
               early_rounds, near_rounds, late_rounds);
      if (early_rounds == 0 || near_rounds == 0 || late_rounds == 0) begin
        fail("the user resets did not fall before, around and after the settle start");
      end
    end

    if (seen_drops != expected_drops) begin
      fail($sformatf("%0d drop events, expected %0d", seen_drops, expected_drops));
    end
    if (corrected_rows == 0 || failed_rows == 0) fail("error injection did not reach the output");
    $display("%0d packets delivered, %0d ended in error, %0d lost to resets, %0d drops counted",
             delivered_packets, error_packets, lost_packets, seen_drops);
    $display("TEST PASSED");
    $finish;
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
