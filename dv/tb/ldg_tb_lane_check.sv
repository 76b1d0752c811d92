// Reference lane-error count at one receiving PHY port

module ldg_tb_lane_check
  import ldg_tb_pkg::*;
(
    input logic i_clk,
    input logic i_enable,
    input logic i_deskewed_with_others,
    input int i_tag_interval[16],
    input int i_rotation,
    input logic [31:0] i_rx_data,
    input logic [3:0] i_rx_k,
    input logic [3:0] i_rx_cv,
    input logic i_rx_lol
);

  // Results read by the test
  int errors = 0;
  int missing_pairs = 0;
  int deskew_misses = 0;
  bit counting = 1'b0;
  bit lol_seen = 1'b0;
  bit stuck_seen = 1'b0;
  int repeats = 0;
  realtime lol_time;
  realtime first_error_time;

  logic [31:0] previous_data;
  logic [3:0] previous_k;
  logic [3:0] previous_cv;
  bit previous_valid = 1'b0;
  longint unsigned word_index = 0;
  bit pair_known = 1'b0;
  longint unsigned run_start = 0;
  longint unsigned run_end = 0;
  bit run_known = 1'b0;
  bit last_run = 1'b0;
  bit trace = 1'b0;
  string name;

  // Equal words in a row, for the repeat and stuck-lane rules
  localparam int STUCK_RUN = 16;
  logic [31:0] last_data;
  logic [3:0] last_k;
  logic [3:0] last_cv;
  bit last_known = 1'b0;
  int run_length = 0;

  // ALIGN slots, numbered from the last seed load. The gap that follows a regular pair is
  // the interval of the newest tag seen at the load, taken when the tag is first seen.
  bit regular_last = 1'b0;
  bit run_good = 1'b0;
  bit first_last = 1'b0;
  bit first_switch = 1'b0;
  bit switch_first_last = 1'b0;
  bit switch_second_last = 1'b0;
  bit damaged_last = 1'b0;
  int since = 0;
  int gap = 0;
  bit tag_known = 1'b0;
  logic [3:0] tag_seen;
  int tag_gap = 0;

  initial begin
    trace = $test$plusargs("LANE_TRACE");
    name  = $sformatf("%m");
  end

  function automatic bit known_code(input logic [7:0] code);
    return code inside {8'hBC, 8'h3C, 8'hFB, 8'hFD, 8'h1C, 8'h5C, 8'h7C, 8'h9C, 8'hDC, 8'hF7,
                        8'hFE};
  endfunction

  // Apply the lane-error rules to one word in sender alignment
  function automatic bit word_error(input logic [31:0] data, input logic [3:0] k,
                                    input logic [3:0] cv);
    if (cv != '0) return 1'b1;
    if (k[3:1] != '0) return 1'b1;
    if (!k[0]) return 1'b0;
    if (!known_code(data[7:0])) return 1'b1;
    if (data[7:0] == 8'hBC) begin
      if (data == 32'h0000_00BC || data == 32'h0000_08BC) return 1'b0;
      return data[9:8] == 2'b00 || crc8(data) != data[31:24];
    end
    if (data[7:0] == 8'h3C) return crc8(data) != data[31:24];
    return 1'b0;
  endfunction

  function automatic void count(input string cause);
    string note;
    note = counting ? "" : " (not counted)";
    if (trace)
      $display("  %s: link cycle %0d word %0d, %s%s", name, link_cycles(0, $realtime),
               word_index, cause, note);
    if (!counting) return;
    if (errors == 0) first_error_time = $realtime;
    errors++;
  endfunction

  always @(posedge i_clk) begin
    logic [63:0] data_pair;
    logic [7:0] k_pair;
    logic [7:0] cv_pair;
    logic [31:0] data;
    logic [3:0] k;
    logic [3:0] cv;
    int shift;
    bit is_align;
    bit is_run;
    bit missing;
    bit run_missing;
    bit same;
    bit repeat_word;
    bit damaged;
    bit regular;
    bit switching;
    bit lost_first;
    bit regular_slot;
    bit slot;
    bit run_over;
    bit overdue;
    int advance;

    // Count from the test's enable until loss of lock or a run of equal words, which
    // disconnect the lane
    if (!i_enable) begin
      counting = 1'b0;
      lol_seen = 1'b0;
      stuck_seen = 1'b0;
    end else if (!lol_seen && !stuck_seen && !i_rx_lol) begin
      counting = 1'b1;
    end

    if (i_rx_lol) begin
      if (counting) begin
        lol_seen = 1'b1;
        lol_time = $realtime;
      end
      counting = 1'b0;
      previous_valid = 1'b0;
      pair_known = 1'b0;
      tag_known = 1'b0;
      regular_last = 1'b0;
      first_last = 1'b0;
      damaged_last = 1'b0;
      switch_first_last = 1'b0;
      switch_second_last = 1'b0;
      run_known = 1'b0;
      last_run = 1'b0;
      last_known = 1'b0;
      run_length = 0;
    end else begin
      // Realign the stream to the sender's word boundary
      shift = (4 - i_rotation) % 4;
      data_pair = {i_rx_data, previous_data} >> (8 * shift);
      k_pair = {i_rx_k, previous_k} >> shift;
      cv_pair = {i_rx_cv, previous_cv} >> shift;
      data = shift == 0 ? i_rx_data : data_pair[31:0];
      k = shift == 0 ? i_rx_k : k_pair[3:0];
      cv = shift == 0 ? i_rx_cv : cv_pair[3:0];
      if (previous_valid || shift == 0) begin
        word_index++;
        is_align = k == 4'b0001 && data[7:0] == 8'h3C && cv == '0 && crc8(data) == data[31:24];
        // A control word other than K28.5 and K28.1 equal to the word before is a repeat
        same = last_known && data == last_data && k == last_k && cv == last_cv;
        repeat_word = same && k == 4'b0001 && !word_error(data, k, cv) &&
            !(data[7:0] inside {8'hBC, 8'h3C});
        if (repeat_word) repeats++;
        run_length = same ? run_length + 1 : 1;
        last_data = data;
        last_k = k;
        last_cv = cv;
        last_known = 1'b1;

        // Take the word as an ALIGN slot or not, and find the seed loads. A
        // damaged word stands in for the first word of a regular pair where it
        // was due, and for the second word of any pair after its first word.
        damaged = repeat_word || word_error(data, k, cv);
        regular = is_align && !data[22];
        switching = is_align && data[22];
        lost_first = pair_known && damaged && !regular_last && since == gap;
        regular_slot = regular || lost_first || (damaged && first_last && !first_switch);
        slot = regular_slot || switching || (damaged && first_last && first_switch);
        run_over = regular_last && !regular_slot;
        overdue = pair_known && !regular_last && !regular_slot && since >= gap + 2;
        missing = pair_known && ((run_over && !run_good) || overdue);
        if (missing) missing_pairs++;
        if (missing || repeat_word || word_error(data, k, cv))
          count($sformatf("%s word %08x k %04b cv %04b, word %0d after the seed load",
                          missing ? "missing pair at" : (repeat_word ? "repeated" : "damaged"),
                          data, k, cv, since));

        // Count the words sent, a switching word dropped or repeated by the PHY included
        advance = 1;
        if (switching && !data[23]) begin
          if (switch_first_last) advance = 0;
        end else if (switching) begin
          if (switch_second_last) advance = 0;
          else if (!switch_first_last && !damaged_last) advance = 2;
        end
        if (run_over || overdue) begin
          since = 0;
          gap = tag_gap;
        end
        since += advance;
        if (is_align && (!tag_known || data[19:16] != tag_seen)) begin
          tag_known = 1'b1;
          tag_seen = data[19:16];
          tag_gap = i_tag_interval[tag_seen];
        end
        if (regular) pair_known = 1'b1;
        run_good = regular_slot && (regular || (regular_last && run_good));
        regular_last = regular_slot;
        first_last = (is_align && !data[23]) || lost_first;
        first_switch = switching;
        switch_first_last = switching && !data[23];
        switch_second_last = switching && data[23];
        damaged_last = damaged;
        if (run_length == STUCK_RUN && counting) begin
          if (trace)
            $display("  %s: link cycle %0d, run of %0d equal words, the lane disconnects", name,
                     link_cycles(0, $realtime), STUCK_RUN);
          stuck_seen = 1'b1;
          counting   = 1'b0;
        end

        // Deskew marks a lane after every run of ALIGN slots, which the lane
        // layer passes up as K28.1 words. A pair without a slot leaves the
        // lane without a mark, which is a deskew error in a later cycle when
        // other lanes release. The lane is then out of the deskewed set until
        // its next run.
        //
        // The far end's next regular pair is due its ALIGN_INTERVAL + 1 words
        // after the last word of a regular run, whatever the PHY dropped or
        // repeated, and sooner after a switching run. Wait from the end of the
        // run, so that a pair that comes after word ALIGN_INTERVAL + 4 of the
        // run is not taken as missing.
        is_run = slot;
        run_missing = 1'b0;
        if (is_run) begin
          if (!last_run) run_start = word_index;
          run_end = word_index;
          run_known = 1'b1;
        end else begin
          if (last_run && trace && word_index - run_start != 2)
            $display("  %s: link cycle %0d, ALIGN run of %0d words at word %0d", name, link_cycles(
                     0, $realtime), word_index - run_start, run_start);
          if (run_known && word_index - run_end >= longint'((pair_known ? gap : tag_gap) + 3)) begin
            run_missing = 1'b1;
            run_known = 1'b0;
          end
        end
        if (run_missing && i_deskewed_with_others) begin
          deskew_misses++;
          count($sformatf("no K28.1 word since the run at word %0d", run_start));
        end
        last_run = is_run;
      end
      previous_valid = 1'b1;
    end
    previous_data = i_rx_data;
    previous_k = i_rx_k;
    previous_cv = i_rx_cv;
  end

endmodule
