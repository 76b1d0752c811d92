// Lane test channel, one direction

module ldg_lane_tb_channel #(
    parameter int LATENCY = 40,
    parameter int LOCK_DELAY = 24
) (
    input logic i_clk,
    input int unsigned i_seed,

    // Far transmitter
    input logic [31:0] i_tx_data,
    input logic [3:0] i_tx_k,
    input logic i_tx_quiet,
    input logic i_tx_pd,

    // Near receiver
    input logic i_rx_pd,
    output logic [31:0] o_rx_data,
    output logic [3:0] o_rx_k,
    output logic [3:0] o_rx_cv,
    output logic o_rx_lol,

    // Delivered words in sent order, for the monitor
    output logic o_record_valid,
    output logic [31:0] o_record_data,
    output logic [3:0] o_record_k,
    output logic o_record_damaged
);

  typedef struct packed {
    logic [31:0] data;
    logic [3:0] k;
    logic dark;
  } line_word_t;

  typedef enum int {
    DAMAGE_CV_ALL,
    DAMAGE_CV_BYTE,
    DAMAGE_K_HIGH,
    DAMAGE_UNKNOWN_K,
    DAMAGE_BAD_K28_5,
    DAMAGE_ALIGN_CRC,
    DAMAGE_INIT_CRC,
    DAMAGE_COMMA,
    DAMAGE_KINDS
  } damage_kind_e;

  // Controls written by the test
  int elastic_percent;
  int damage_left;
  bit damage_over_align;
  bit damage_at_align;
  int damage_align_skip;
  int damage_lead;
  bit damage_align_code;
  bit damage_all;
  int damage_period;
  bit lol_force;
  bit noise;
  bit stuck;
  bit stuck_toggle;

  // Results read by the test
  int injected;
  int drops;
  int repeats;
  int relocks;
  int rotation;
  bit [3:0] rotations_seen;

  line_word_t line[$];
  line_word_t stuck_word;
  bit pair_touched;
  bit started;
  int lock_wait;
  int period_count;
  logic [31:0] random_state;
  logic [31:0] previous_data;
  logic [3:0] previous_k;
  logic [3:0] previous_cv;

  function automatic logic [31:0] next_random();
    random_state = random_state ^ (random_state << 13);
    random_state = random_state ^ (random_state >> 17);
    random_state = random_state ^ (random_state << 5);
    return random_state;
  endfunction

  function automatic bit is_align(line_word_t word);
    return !word.dark && (word.k == 4'b0001) && (word.data[7:0] == 8'h3C);
  endfunction

  // Damage a word in sent order so that it is exactly one lane error
  function automatic void damage(inout logic [31:0] data, inout logic [3:0] k,
                                 inout logic [3:0] cv);
    damage_kind_e kind;
    int byte_index;
    int cv_index;
    kind = damage_kind_e'(next_random() % DAMAGE_KINDS);
    byte_index = 1 + int'(next_random() % 3);
    cv_index = int'(next_random() % 4);

    // A K28.1 symbol with a disparity error reads as K28.1 with every byte flagged
    if (damage_align_code) begin
      data = {next_random() >> 8, 8'h3C};
      k = 4'b0001;
      cv = 4'hF;
      return;
    end
    unique case (kind)
      DAMAGE_CV_ALL: begin
        data = next_random();
        cv   = 4'hF;
      end
      DAMAGE_CV_BYTE: cv[cv_index] = 1'b1;
      DAMAGE_K_HIGH: begin
        data[byte_index*8+:8] = 8'h1C;
        k[byte_index] = 1'b1;
      end
      DAMAGE_UNKNOWN_K: begin
        data[7:0] = 8'hFC;
        k = 4'b0001;
      end
      DAMAGE_BAD_K28_5: begin
        data = {data[31:16], 8'h80, 8'hBC};
        k = 4'b0001;
      end
      DAMAGE_ALIGN_CRC: begin
        data = {8'h00, data[23:8], 8'h3C};
        data[31:24] = ~ldg_pkg::crc8_word(data);
        k = 4'b0001;
      end
      DAMAGE_COMMA: begin
        data[byte_index*8+:8] = (byte_index == 2) ? 8'h3C : 8'hBC;
        k[byte_index] = 1'b1;
      end
      default: begin
        data = {8'h00, 8'h00, 8'h01, 8'hBC};
        data[31:24] = ~ldg_pkg::crc8_word(data);
        k = 4'b0001;
      end
    endcase
  endfunction

  always @(posedge i_clk) begin
    line_word_t out;
    logic [31:0] data;
    logic [3:0] k;
    logic [3:0] cv;
    logic [63:0] stream_data;
    logic [7:0] stream_k;
    logic [7:0] stream_cv;
    bit damaged;
    bit lead_ok;
    bit lol;
    int excess;
    logic [31:0] noise_bits;

    if (!started) begin
      random_state = i_seed | 32'h1;
      for (int i = 0; i < LATENCY; i++) begin
        line.push_back('{data: 32'h0, k: 4'h0, dark: 1'b1});
      end
      started   = 1'b1;
      lock_wait = LOCK_DELAY;
    end

    // Carry the far transmitter word down the line
    line.push_back('{data: i_tx_data, k: i_tx_k, dark: i_tx_quiet || i_tx_pd});

    // Drop or repeat one ALIGN word of a pair, as the elastic buffer may
    excess = line.size() - (LATENCY + 1);
    if (is_align(
            line[0]
        ) && !pair_touched && (line.size() > 1) &&
            (int'(next_random() % 100) < elastic_percent)) begin
      pair_touched = 1'b1;
      noise_bits   = next_random();
      if (is_align(line[1]) && ((excess > 0) || ((excess == 0) && noise_bits[0]))) begin
        void'(line.pop_front());
        out = line.pop_front();
        drops++;
      end else begin
        out = line[0];
        repeats++;
      end
    end else begin
      out = line.pop_front();
    end
    if (!is_align(out)) begin
      pair_touched = 1'b0;
    end

    // Apply stuck lane and damage
    if (stuck) begin
      if (stuck_toggle) stuck_word.data[8] = !stuck_word.data[8];
      out = stuck_word;
    end else begin
      stuck_word = out;
    end
    data = out.data;
    k = out.k;
    cv = 4'h0;
    damaged = 1'b0;
    if (damage_at_align && is_align(out)) begin
      if (damage_align_skip > 0) begin
        damage_align_skip--;
      end else begin
        damage_at_align   = 1'b0;
        damage_over_align = 1'b1;
      end
    end

    // Keep damage for the word that lies damage_lead words before the first word of a pair
    lead_ok = 1'b1;
    if (damage_lead > 0) begin
      lead_ok = !is_align(out) && (line.size() >= damage_lead) && is_align(line[damage_lead-1]);
      for (int i = 0; i < damage_lead - 1 && i < line.size(); i++) begin
        if (is_align(line[i])) lead_ok = 1'b0;
      end
    end
    if (!out.dark && (damage_left > 0) && lead_ok && !damage_at_align &&
        (damage_over_align || !is_align(
            out
        ))) begin
      damage(data, k, cv);
      damaged = 1'b1;
      damage_left--;
      if (damage_left == 0) begin
        damage_over_align = 1'b0;
      end
    end
    if (damage_all) begin
      cv = 4'hF;
    end
    if (!out.dark && (damage_period > 0)) begin
      period_count++;
      if (period_count >= damage_period) begin
        period_count = 0;
        cv = 4'hF;
        damaged = 1'b1;
      end
    end

    // Deliver noise in place of a dark line when asked
    if (noise && out.dark) begin
      out.dark = 1'b0;
      data = next_random();
      noise_bits = next_random();
      k = noise_bits[3:0];
      cv = noise_bits[7:4];
    end

    // Lose lock while the far transmitter is dark, then wait to relock
    lol = out.dark || lol_force || i_rx_pd;
    if (lol) begin
      lock_wait = LOCK_DELAY;
    end else if (lock_wait > 0) begin
      lock_wait--;
      lol = 1'b1;
      if (lock_wait == 0) begin
        rotation = int'(next_random() % 4);
        rotations_seen[rotation] = 1'b1;
        relocks++;
      end
    end

    // Report the word in sent order
    o_record_valid   <= !lol;
    o_record_data    <= data;
    o_record_k       <= k;
    o_record_damaged <= damaged;
    if (!lol && damaged) begin
      injected++;
    end

    // Shift the byte stream by the rotation
    stream_data = {data, previous_data};
    stream_k = {k, previous_k};
    stream_cv = {cv, previous_cv};
    previous_data = data;
    previous_k = k;
    previous_cv = cv;
    if (lol) begin
      noise_bits = next_random();
      o_rx_data <= noise_bits;
      o_rx_k    <= noise_bits[7:4];
      o_rx_cv   <= noise_bits[3:0];
    end else begin
      o_rx_data <= stream_data[(4-rotation)*8+:32];
      o_rx_k    <= stream_k[(4-rotation)+:4];
      o_rx_cv   <= stream_cv[(4-rotation)+:4];
    end
    o_rx_lol <= lol;
  end

endmodule
