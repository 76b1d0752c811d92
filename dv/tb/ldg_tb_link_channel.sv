// Channel between two linked devices

module ldg_tb_link_channel
  import ldg_tb_8b10b_pkg::*;
#(
    parameter int LANES = 4,
    parameter int LATENCY = 40,
    parameter int MAX_SKEW = 16,
    parameter int LOCK_CYCLES = 16,
    parameter int unsigned SEED = 1
) (
    input logic i_clk,

    input logic [LANES-1:0][WORD_BITS-1:0] i_a_tx_data,
    input logic [LANES-1:0][WORD_BYTES-1:0] i_a_tx_k,
    input logic [LANES-1:0] i_a_tx_quiet,
    input logic [LANES-1:0] i_a_pd,
    output logic [LANES-1:0][WORD_BITS-1:0] o_a_rx_data,
    output logic [LANES-1:0][WORD_BYTES-1:0] o_a_rx_k,
    output logic [LANES-1:0][WORD_BYTES-1:0] o_a_rx_cv,
    output logic [LANES-1:0] o_a_rx_lol,

    input logic [LANES-1:0][WORD_BITS-1:0] i_b_tx_data,
    input logic [LANES-1:0][WORD_BYTES-1:0] i_b_tx_k,
    input logic [LANES-1:0] i_b_tx_quiet,
    input logic [LANES-1:0] i_b_pd,
    output logic [LANES-1:0][WORD_BITS-1:0] o_b_rx_data,
    output logic [LANES-1:0][WORD_BYTES-1:0] o_b_rx_k,
    output logic [LANES-1:0][WORD_BYTES-1:0] o_b_rx_cv,
    output logic [LANES-1:0] o_b_rx_lol
);

  localparam int A_TO_B = 0;
  localparam int B_TO_A = 1;

  typedef enum int {
    ACTION_FLIP,
    ACTION_BURST,
    ACTION_SILENT,
    ACTION_LOSE_LOCK,
    ACTION_STUCK,
    ACTION_CANCEL,
    ACTION_FREEZE,
    ACTION_ROTATION,
    ACTION_REPLACE,
    ACTION_ALIGN_CODE,
    ACTION_SLIP,
    ACTION_AIMED,
    ACTION_SWITCH_AIMED,
    ACTION_ALIGN_SWAP,
    ACTION_ALIGN_PITCH,
    ACTION_DEAD
  } action_e;

  typedef struct {
    action_e action;
    int count;
    int bits;
    word_kind_e kind;
    int data_index;
    logic [WORD_BITS-1:0] mask;
    logic [WORD_BITS-1:0] value;
    int lead;
    int slip;
  } request_t;

  int unsigned seed = SEED;

  // Per lane direction, indexed [direction][lane]
  request_t requests[2][LANES];
  logic [WORD_BITS-1:0] replace_data[2][LANES];
  bit request_valid[2][LANES];
  event request_event;
  phy_stats_t stats[2][LANES];
  bit damage_seen[2][LANES];
  longint unsigned damage_cycle[2][LANES];
  realtime damage_time[2][LANES];
  int hits[2][LANES];
  realtime hit_time[2][LANES];
  word_kind_e hit_kind[2][LANES];
  bit fault_idle[2][LANES];
  int rotation[2][LANES];
  int skew[2][LANES];
  bit frozen[2][LANES];
  logic [WORD_BITS-1:0] frozen_data[2][LANES];
  logic [WORD_BYTES-1:0] frozen_k[2][LANES];
  realtime frozen_time[2][LANES];
  int hit_position[2][LANES];
  bit slip_planned[2][LANES];
  bit slip_done[2][LANES];

  // Take every transmitter as quiet until the devices' resets reach their ports
  // The link reset is held from time zero and registered once in each device, so
  // its PHY ports carry power-up values at the first two edges. Words sent then
  // would move the lane models' random draws with the initial state.
  localparam int POWER_UP_EDGES = 2;
  int edges_seen = 0;
  logic [LANES-1:0] a_quiet;
  logic [LANES-1:0] b_quiet;

  always @(posedge i_clk) begin
    if (edges_seen < POWER_UP_EDGES) edges_seen <= edges_seen + 1;
  end

  assign a_quiet = i_a_tx_quiet | {LANES{edges_seen < POWER_UP_EDGES}};
  assign b_quiet = i_b_tx_quiet | {LANES{edges_seen < POWER_UP_EDGES}};

  // Frame word position of each word sent, as the far end reassembles them in ascending lane
  // order: SOF 0, payload words from 1, END last, and -1 for every other word
  int tx_position[2][LANES];
  bit position_in_frame_r[2] = '{1'b0, 1'b0};
  int position_r[2] = '{0, 0};
  bit position_in_frame_nxt[2];
  int position_nxt[2];

  always_comb begin
    for (int d = 0; d < 2; d++) begin
      position_in_frame_nxt[d] = position_in_frame_r[d];
      position_nxt[d] = position_r[d];
      for (int l = 0; l < LANES; l++) begin
        logic [WORD_BITS-1:0] data;
        logic [WORD_BYTES-1:0] k;
        bit quiet;
        data = d == A_TO_B ? i_a_tx_data[l] : i_b_tx_data[l];
        k = d == A_TO_B ? i_a_tx_k[l] : i_b_tx_k[l];
        quiet = d == A_TO_B ? (a_quiet[l] !== 1'b0 || i_a_pd[l] !== 1'b0) :
            (b_quiet[l] !== 1'b0 || i_b_pd[l] !== 1'b0);
        tx_position[d][l] = -1;
        if (quiet) begin
          tx_position[d][l] = -1;
        end else if (k == CONTROL_K && data[7:0] == CODE_SOF) begin
          position_in_frame_nxt[d] = 1'b1;
          position_nxt[d] = 0;
          tx_position[d][l] = 0;
        end else if (position_in_frame_nxt[d] && (k == '0 || (k == CONTROL_K &&
                                                               data[7:0] == CODE_END))) begin
          position_nxt[d]++;
          tx_position[d][l] = position_nxt[d];
          if (k != '0) position_in_frame_nxt[d] = 1'b0;
        end
      end
    end
  end

  always @(posedge i_clk) begin
    position_in_frame_r <= position_in_frame_nxt;
    position_r <= position_nxt;
  end

  // Words of each lane sent inside a frame, from its SOF to its END in the order in which the
  // striping puts them, lanes in ascending order within a cycle. Control words between rows of
  // a frame are inside it. The top bit is the frame state after them.
  logic [LANES:0] a_inside;
  logic [LANES:0] b_inside;
  bit a_in_frame = 1'b0;
  bit b_in_frame = 1'b0;

  function automatic logic [LANES:0] find_inside(
      input logic [LANES-1:0][WORD_BITS-1:0] data, input logic [LANES-1:0][WORD_BYTES-1:0] k,
      input logic [LANES-1:0] quiet, input bit in_frame_before);
    logic [LANES:0] words;
    bit in_frame;
    in_frame = in_frame_before;
    words = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (quiet[lane]) continue;
      words[lane] = in_frame;
      if (k[lane] == CONTROL_K && data[lane][7:0] == CODE_SOF) begin
        words[lane] = 1'b1;
        in_frame = 1'b1;
      end else if (k[lane] == CONTROL_K && data[lane][7:0] == CODE_END) begin
        words[lane] = in_frame;
        in_frame = 1'b0;
      end
    end
    words[LANES] = in_frame;
    return words;
  endfunction

  assign a_inside = find_inside(i_a_tx_data, i_a_tx_k, a_quiet | i_a_pd, a_in_frame);
  assign b_inside = find_inside(i_b_tx_data, i_b_tx_k, b_quiet | i_b_pd, b_in_frame);

  always @(posedge i_clk) begin
    a_in_frame <= a_inside[LANES];
    b_in_frame <= b_inside[LANES];
  end

  // Replace the seed, at time zero only
  function automatic void set_seed(input int unsigned value);
    seed = value;
  endfunction

  // Give every lane direction its own seed
  function automatic int unsigned lane_seed(input int unsigned base, input int lane,
                                            input int direction);
    logic [31:0] value;
    value = base ^ (32'(lane) * 32'h9E37_79B9) ^ (32'(direction) * 32'h85EB_CA6B);
    value ^= value >> 16;
    value *= 32'h7FEB_352D;
    value ^= value >> 15;
    return value;
  endfunction

  // Item of a list of numbers separated by commas, -1 when the list is shorter
  function automatic int list_item(input string text, input int index);
    int item;
    int value;
    bit digits;
    item   = 0;
    value  = 0;
    digits = 1'b0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        if (item == index) return digits ? value : -1;
        item++;
        value  = 0;
        digits = 1'b0;
      end else if (text[i] >= "0" && text[i] <= "9") begin
        value  = 10 * value + int'(text[i] - "0");
        digits = 1'b1;
      end
    end
    return -1;
  endfunction

  // Pass a fault call to the lane direction named by index
  task automatic post(input int direction, input int lane, input request_t request);
    if (lane < 0 || lane >= LANES || direction < A_TO_B || direction > B_TO_A) begin
      $error("%m: no lane %0d in direction %0d", lane, direction);
      return;
    end
    requests[direction][lane] = request;
    request_valid[direction][lane] = 1'b1;
    ->request_event;
  endtask

  task automatic flip_bits(input int direction, input int lane, input int n_words,
                           input int bits_per_word, input word_kind_e kind = KIND_ANY,
                           input int data_index = 0);
    post(direction, lane, '{ACTION_FLIP, n_words, bits_per_word, kind, data_index, '0, '0, 0, 0});
  endtask

  task automatic burst(input int direction, input int lane, input int len,
                       input word_kind_e kind = KIND_ANY, input int data_index = 0,
                       input logic [WORD_BITS-1:0] mask = '0,
                       input logic [WORD_BITS-1:0] value = '0, input int lead = 0,
                       input int slip = 0);
    post(direction, lane, '{ACTION_BURST, len, 0, kind, data_index, mask, value, lead, slip});
  endtask

  // Burst aimed at the frame word of a position, or at a word matching kind, mask and value
  // with position -1, and started offset words from it, with an optional ALIGN slip (1 drop,
  // 2 repeat) on the pair that the target starts
  task automatic burst_aimed(input int direction, input int lane, input int len,
                             input word_kind_e kind, input int position, input int offset,
                             input logic [WORD_BITS-1:0] mask, input logic [WORD_BITS-1:0] value,
                             input int slip);
    post(direction, lane, '{ACTION_AIMED, len, 0, kind, position, mask, value, offset, slip});
  endtask

  // Burst started offset words from the first word of the next switching ALIGN pair, with the
  // sender's interval for a sender that does not flag its switching pairs, and an optional slip
  // (1 drop, 2 repeat) of the pair's first word
  task automatic burst_switch_pair(input int direction, input int lane, input int len,
                                   input int offset, input int interval, input int slip = 0);
    post(direction, lane,
         '{ACTION_SWITCH_AIMED, len, interval, KIND_ALIGN, -1, '0, '0, offset, slip});
  endtask

  // Sender's ALIGN interval for telling switching pairs from regular ones, given while no switch
  // is under way
  task automatic set_align_interval(input int direction, input int lane, input int interval);
    post(direction, lane, '{ACTION_ALIGN_PITCH, interval, 0, KIND_ANY, 0, '0, '0, 0, 0});
  endtask

  // Data words (pattern bit clear) or damaged words (set) in place of the next ALIGN words, from
  // the first word of a regular pair on
  task automatic replace_align(input int direction, input int lane, input int words,
                               input logic [7:0] damaged);
    post(direction, lane,
         '{ACTION_ALIGN_SWAP, words, int'(damaged), KIND_ALIGN, 0, '0, '0, 0, 0});
  endtask

  task automatic silent_byte(input int direction, input int lane, input int byte_index,
                             input word_kind_e kind = KIND_DATA, input int data_index = 0);
    post(direction, lane, '{ACTION_SILENT, byte_index, 0, kind, data_index, '0, '0, 0, 0});
  endtask

  task automatic align_code(input int direction, input int lane, input word_kind_e kind = KIND_DATA,
                            input int data_index = 0, input int lead = 0);
    request_t request;
    request = '{action: ACTION_ALIGN_CODE, kind: kind, default: 0};
    request.count = lead;
    request.data_index = data_index;
    post(direction, lane, request);
  endtask

  task automatic lose_lock(input int direction, input int lane, input int cycles);
    post(direction, lane, '{ACTION_LOSE_LOCK, cycles, 0, KIND_ANY, 0, '0, '0, 0, 0});
  endtask

  // Set clock correction on every lane direction
  real  clock_correction = 0.0;
  event clock_correction_event;

  task automatic set_clock_correction(input real probability);
    clock_correction = probability;
    ->clock_correction_event;
  endtask

  task automatic cancel(input int direction, input int lane);
    post(direction, lane, '{ACTION_CANCEL, 0, 0, KIND_ANY, 0, '0, '0, 0, 0});
  endtask

  task automatic stuck(input int direction, input int lane, input bit on);
    post(direction, lane, '{ACTION_STUCK, int'(on), 0, KIND_ANY, 0, '0, '0, 0, 0});
  endtask

  // Hold a lane direction without lock, as from power-up when called at time zero
  task automatic dead(input int direction, input int lane, input bit on);
    post(direction, lane, '{ACTION_DEAD, int'(on), 0, KIND_ANY, 0, '0, '0, 0, 0});
  endtask

  // Stick a lane on the first word at its receive port that matches, such as one ACK word
  task automatic freeze_on(input int direction, input int lane, input logic [WORD_BITS-1:0] mask,
                           input logic [WORD_BITS-1:0] value, input logic [WORD_BYTES-1:0] k);
    post(direction, lane, '{ACTION_FREEZE, 0, int'(k), KIND_ANY, 0, mask, value, 0, 0});
  endtask

  // Drop (1) or repeat (2) the first word of the next untouched ALIGN pair of a lane direction
  task automatic slip_next_pair(input int direction, input int lane, input int slip);
    post(direction, lane, '{ACTION_SLIP, slip, 0, KIND_ANY, 0, '0, '0, 0, 0});
  endtask

  // Put a given word and K flags in place of the next sent word whose masked bits match
  task automatic replace(input int direction, input int lane, input logic [WORD_BITS-1:0] mask,
                         input logic [WORD_BITS-1:0] value, input logic [WORD_BITS-1:0] data,
                         input logic [WORD_BYTES-1:0] k);
    replace_data[direction][lane] = data;
    post(direction, lane, '{ACTION_REPLACE, int'(k), 0, KIND_ANY, 0, mask, value, 0, 0});
  endtask

  // Fix the byte rotation a lane takes at its next lock (-1 draws it again)
  task automatic set_rotation(input int direction, input int lane, input int bytes);
    post(direction, lane, '{ACTION_ROTATION, bytes, 0, KIND_ANY, 0, '0, '0, 0, 0});
  endtask

  // Each lane direction is gen_lane[i].u_a_to_b or gen_lane[i].u_b_to_a. A test
  // with a constant lane calls the lane model directly, for example
  // gen_lane[2].u_a_to_b.burst(3), and one with a lane in a variable uses the
  // tasks above. Skews are drawn from the seed at the first clock edge unless
  // set_skew is called on the lane model at time zero.
  for (genvar lane = 0; lane < LANES; lane++) begin : gen_lane
    ldg_tb_phy_channel #(
        .LATENCY(LATENCY),
        .MAX_SKEW(MAX_SKEW),
        .LOCK_CYCLES(LOCK_CYCLES)
    ) u_a_to_b (
        .i_clk(i_clk),
        .i_seed(lane_seed(seed, lane, 0)),
        .i_tx_data(i_a_tx_data[lane]),
        .i_tx_k(i_a_tx_k[lane]),
        .i_tx_quiet(a_quiet[lane]),
        .i_tx_pd(i_a_pd[lane]),
        .i_tx_in_frame(a_inside[lane]),
        .i_tx_position(tx_position[A_TO_B][lane]),
        .i_rx_pd(i_b_pd[lane]),
        .o_rx_data(o_b_rx_data[lane]),
        .o_rx_k(o_b_rx_k[lane]),
        .o_rx_cv(o_b_rx_cv[lane]),
        .o_rx_lol(o_b_rx_lol[lane])
    );

    ldg_tb_phy_channel #(
        .LATENCY(LATENCY),
        .MAX_SKEW(MAX_SKEW),
        .LOCK_CYCLES(LOCK_CYCLES)
    ) u_b_to_a (
        .i_clk(i_clk),
        .i_seed(lane_seed(seed, lane, 1)),
        .i_tx_data(i_b_tx_data[lane]),
        .i_tx_k(i_b_tx_k[lane]),
        .i_tx_quiet(b_quiet[lane]),
        .i_tx_pd(i_b_pd[lane]),
        .i_tx_in_frame(b_inside[lane]),
        .i_tx_position(tx_position[B_TO_A][lane]),
        .i_rx_pd(i_a_pd[lane]),
        .o_rx_data(o_a_rx_data[lane]),
        .o_rx_k(o_a_rx_k[lane]),
        .o_rx_cv(o_a_rx_cv[lane]),
        .o_rx_lol(o_a_rx_lol[lane])
    );

    // Put even and odd lanes at the two ends of the skew range when asked, or take the skews
    // from A to B from a list, lane 0 first
    initial begin
      string skews;
      if ($test$plusargs("SKEW_SPREAD")) begin
        u_a_to_b.set_skew(lane % 2 == 0 ? 0 : MAX_SKEW);
        u_b_to_a.set_skew(lane % 2 == 0 ? MAX_SKEW : 0);
      end
      if ($value$plusargs("SKEWS_AB=%s", skews) && list_item(skews, lane) >= 0)
        u_a_to_b.set_skew(list_item(skews, lane));
    end

    // Carry out posted calls
    always @(request_event) begin
      if (request_valid[A_TO_B][lane]) begin
        request_valid[A_TO_B][lane] = 1'b0;
        case (requests[A_TO_B][lane].action)
          ACTION_FLIP:
          u_a_to_b.flip_bits(requests[A_TO_B][lane].count, requests[A_TO_B][lane].bits,
                             requests[A_TO_B][lane].kind, requests[A_TO_B][lane].data_index);
          ACTION_BURST:
          u_a_to_b.burst(requests[A_TO_B][lane].count, requests[A_TO_B][lane].kind,
                         requests[A_TO_B][lane].data_index, requests[A_TO_B][lane].mask,
                         requests[A_TO_B][lane].value, requests[A_TO_B][lane].lead,
                         requests[A_TO_B][lane].slip);
          ACTION_SILENT:
          u_a_to_b.silent_byte(requests[A_TO_B][lane].count, requests[A_TO_B][lane].kind,
                               requests[A_TO_B][lane].data_index);
          ACTION_LOSE_LOCK: u_a_to_b.lose_lock(requests[A_TO_B][lane].count);
          ACTION_CANCEL: u_a_to_b.cancel_fault();
          ACTION_FREEZE:
          u_a_to_b.freeze_on(requests[A_TO_B][lane].mask, requests[A_TO_B][lane].value,
                             4'(requests[A_TO_B][lane].bits));
          ACTION_ROTATION: u_a_to_b.set_rotation(requests[A_TO_B][lane].count);
          ACTION_REPLACE:
          u_a_to_b.replace(requests[A_TO_B][lane].mask, requests[A_TO_B][lane].value,
                           replace_data[A_TO_B][lane], 4'(requests[A_TO_B][lane].count));
          ACTION_ALIGN_CODE:
          u_a_to_b.align_code(requests[A_TO_B][lane].kind, requests[A_TO_B][lane].data_index,
                            requests[A_TO_B][lane].count);
          ACTION_SLIP: u_a_to_b.slip_next_pair(requests[A_TO_B][lane].count);
          ACTION_DEAD: u_a_to_b.dead(requests[A_TO_B][lane].count != 0);
          ACTION_AIMED:
          u_a_to_b.burst_aimed(requests[A_TO_B][lane].count, requests[A_TO_B][lane].kind,
                               requests[A_TO_B][lane].data_index, requests[A_TO_B][lane].lead,
                               requests[A_TO_B][lane].mask, requests[A_TO_B][lane].value,
                               requests[A_TO_B][lane].slip);
          ACTION_SWITCH_AIMED:
          u_a_to_b.burst_switch_pair(requests[A_TO_B][lane].count, requests[A_TO_B][lane].lead,
                                     requests[A_TO_B][lane].bits, requests[A_TO_B][lane].slip);
          ACTION_ALIGN_SWAP:
          u_a_to_b.replace_align(requests[A_TO_B][lane].count, 8'(requests[A_TO_B][lane].bits));
          ACTION_ALIGN_PITCH: u_a_to_b.set_align_interval(requests[A_TO_B][lane].count);
          default: u_a_to_b.stuck(requests[A_TO_B][lane].count != 0);
        endcase
      end
      if (request_valid[B_TO_A][lane]) begin
        request_valid[B_TO_A][lane] = 1'b0;
        case (requests[B_TO_A][lane].action)
          ACTION_FLIP:
          u_b_to_a.flip_bits(requests[B_TO_A][lane].count, requests[B_TO_A][lane].bits,
                             requests[B_TO_A][lane].kind, requests[B_TO_A][lane].data_index);
          ACTION_BURST:
          u_b_to_a.burst(requests[B_TO_A][lane].count, requests[B_TO_A][lane].kind,
                         requests[B_TO_A][lane].data_index, requests[B_TO_A][lane].mask,
                         requests[B_TO_A][lane].value, requests[B_TO_A][lane].lead,
                         requests[B_TO_A][lane].slip);
          ACTION_SILENT:
          u_b_to_a.silent_byte(requests[B_TO_A][lane].count, requests[B_TO_A][lane].kind,
                               requests[B_TO_A][lane].data_index);
          ACTION_LOSE_LOCK: u_b_to_a.lose_lock(requests[B_TO_A][lane].count);
          ACTION_CANCEL: u_b_to_a.cancel_fault();
          ACTION_FREEZE:
          u_b_to_a.freeze_on(requests[B_TO_A][lane].mask, requests[B_TO_A][lane].value,
                             4'(requests[B_TO_A][lane].bits));
          ACTION_ROTATION: u_b_to_a.set_rotation(requests[B_TO_A][lane].count);
          ACTION_REPLACE:
          u_b_to_a.replace(requests[B_TO_A][lane].mask, requests[B_TO_A][lane].value,
                           replace_data[B_TO_A][lane], 4'(requests[B_TO_A][lane].count));
          ACTION_ALIGN_CODE:
          u_b_to_a.align_code(requests[B_TO_A][lane].kind, requests[B_TO_A][lane].data_index,
                            requests[B_TO_A][lane].count);
          ACTION_SLIP: u_b_to_a.slip_next_pair(requests[B_TO_A][lane].count);
          ACTION_DEAD: u_b_to_a.dead(requests[B_TO_A][lane].count != 0);
          ACTION_AIMED:
          u_b_to_a.burst_aimed(requests[B_TO_A][lane].count, requests[B_TO_A][lane].kind,
                               requests[B_TO_A][lane].data_index, requests[B_TO_A][lane].lead,
                               requests[B_TO_A][lane].mask, requests[B_TO_A][lane].value,
                               requests[B_TO_A][lane].slip);
          ACTION_SWITCH_AIMED:
          u_b_to_a.burst_switch_pair(requests[B_TO_A][lane].count, requests[B_TO_A][lane].lead,
                                     requests[B_TO_A][lane].bits, requests[B_TO_A][lane].slip);
          ACTION_ALIGN_SWAP:
          u_b_to_a.replace_align(requests[B_TO_A][lane].count, 8'(requests[B_TO_A][lane].bits));
          ACTION_ALIGN_PITCH: u_b_to_a.set_align_interval(requests[B_TO_A][lane].count);
          default: u_b_to_a.stuck(requests[B_TO_A][lane].count != 0);
        endcase
      end
    end

    always @(clock_correction_event) begin
      u_a_to_b.set_clock_correction(clock_correction);
      u_b_to_a.set_clock_correction(clock_correction);
    end

    // Mirror results into indexable arrays
    always @(posedge i_clk) begin
      stats[A_TO_B][lane] = u_a_to_b.stats;
      stats[B_TO_A][lane] = u_b_to_a.stats;
      damage_seen[A_TO_B][lane] = u_a_to_b.damage_seen;
      damage_seen[B_TO_A][lane] = u_b_to_a.damage_seen;
      damage_cycle[A_TO_B][lane] = u_a_to_b.damage_cycle;
      damage_cycle[B_TO_A][lane] = u_b_to_a.damage_cycle;
      skew[A_TO_B][lane] = u_a_to_b.skew;
      skew[B_TO_A][lane] = u_b_to_a.skew;
      damage_time[A_TO_B][lane] = u_a_to_b.damage_time;
      damage_time[B_TO_A][lane] = u_b_to_a.damage_time;
      hits[A_TO_B][lane] = u_a_to_b.hits;
      hits[B_TO_A][lane] = u_b_to_a.hits;
      hit_time[A_TO_B][lane] = u_a_to_b.hit_time;
      hit_time[B_TO_A][lane] = u_b_to_a.hit_time;
      hit_kind[A_TO_B][lane] = u_a_to_b.hit_kind;
      hit_kind[B_TO_A][lane] = u_b_to_a.hit_kind;
      fault_idle[A_TO_B][lane] = u_a_to_b.fault_idle() && !request_valid[A_TO_B][lane];
      fault_idle[B_TO_A][lane] = u_b_to_a.fault_idle() && !request_valid[B_TO_A][lane];
      rotation[A_TO_B][lane] = u_a_to_b.rotation;
      rotation[B_TO_A][lane] = u_b_to_a.rotation;
      frozen[A_TO_B][lane] = u_a_to_b.frozen;
      frozen[B_TO_A][lane] = u_b_to_a.frozen;
      frozen_data[A_TO_B][lane] = u_a_to_b.frozen_data;
      frozen_data[B_TO_A][lane] = u_b_to_a.frozen_data;
      frozen_k[A_TO_B][lane] = u_a_to_b.frozen_k;
      frozen_k[B_TO_A][lane] = u_b_to_a.frozen_k;
      frozen_time[A_TO_B][lane] = u_a_to_b.frozen_time;
      frozen_time[B_TO_A][lane] = u_b_to_a.frozen_time;
      hit_position[A_TO_B][lane] = u_a_to_b.hit_position;
      hit_position[B_TO_A][lane] = u_b_to_a.hit_position;
      slip_planned[A_TO_B][lane] = u_a_to_b.slip_planned;
      slip_planned[B_TO_A][lane] = u_b_to_a.slip_planned;
      slip_done[A_TO_B][lane] = u_a_to_b.slip_done;
      slip_done[B_TO_A][lane] = u_b_to_a.slip_done;
    end
  end

endmodule
