// Lane set LSET sender

module ldg_lane_set_lset_tx
  import ldg_pkg::*;
#(
    parameter int LANES = 4,
    parameter int TAG_BITS = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_far_reset,
    input logic i_cfg_master,

    // Table in force, for answers
    input logic [LANES-1:0][1:0] i_role,
    input logic [LANES-1:0][1:0] i_dir,
    input logic [7:0] i_interval,

    // Answer owed to the far end
    input logic i_answer_due,
    input logic i_far_accepted,
    input logic i_far_automatic,
    input logic i_far_warm,
    input logic [TAG_BITS-1:0] i_far_tag,
    output logic o_answer_loaded,

    // Own request
    input logic i_pending,
    input logic i_request_due,
    input logic i_request_automatic,
    input logic i_request_warm,
    input logic [LANES-1:0][1:0] i_request_role,
    input logic [LANES-1:0][1:0] i_request_dir,
    input logic [7:0] i_request_interval,
    input logic [TAG_BITS-1:0] i_request_tag,
    output logic o_request_loaded,
    output logic o_request_repeat,

    // LSET words
    output logic o_lset_valid,
    input logic i_lset_ready,
    output logic [LSET_WORDS-1:0][WORD_BITS-1:0] o_lset_words
);

  localparam int FIELD_BITS = 2 * LANES;
  localparam int WORD_FIELD_BITS = 2 * MAX_LANES;
  localparam int REPEAT_BITS = 6;

  typedef logic [LANES-1:0][1:0] field_t;
  typedef logic [TAG_BITS-1:0] tag_t;

  // LSET words
  function automatic word_t table_word(logic [7:0] code, field_t field, logic [1:0] fill);
    logic [WORD_FIELD_BITS-1:0] bits;
    bits = {MAX_LANES{fill}};
    bits[FIELD_BITS-1:0] = field;
    return seal_control(code, bits[7:0], bits[15:8]);
  endfunction

  function automatic word_t interval_word(logic [7:0] interval);
    return seal_control(CODE_LSET_INTERVAL, interval, 8'h00);
  endfunction

  function automatic word_t header_word(lset_op_e op, logic is_automatic, logic warm, logic master,
                                        tag_t tag);
    return seal_control(CODE_LSET, {3'b000, warm, master, is_automatic, op}, tag);
  endfunction

  logic send_busy_r;
  logic send_request_r;
  word_t [LSET_WORDS-1:0] send_words_r;
  logic [REPEAT_BITS-1:0] repeat_count_r;
  logic send_busy_nxt;
  logic send_request_nxt;
  word_t [LSET_WORDS-1:0] send_words_nxt;
  logic [REPEAT_BITS-1:0] repeat_count_nxt;
  logic load_answer;
  logic load_request;
  logic request_repeat;

  always_comb begin
    send_busy_nxt = send_busy_r;
    send_request_nxt = send_request_r;
    send_words_nxt = send_words_r;
    repeat_count_nxt = repeat_count_r;
    request_repeat = 1'b0;

    // Send answers first, then the request
    load_answer = !send_busy_r && i_answer_due;
    load_request = !send_busy_r && !i_answer_due && i_pending && i_request_due;
    if (send_busy_r && i_lset_ready) begin
      send_busy_nxt = 1'b0;
      if (send_request_r) begin
        repeat_count_nxt = '0;
      end
    end
    if (load_answer) begin
      send_busy_nxt = 1'b1;
      send_request_nxt = 1'b0;
      send_words_nxt[0] = header_word(
        i_far_accepted ? LSET_ACCEPT : LSET_REFUSE,
        i_far_automatic,
        i_far_warm,
        i_cfg_master,
        i_far_tag
      );
      send_words_nxt[1] = table_word(CODE_LSET_ROLES, i_role, ROLE_OFF);
      send_words_nxt[2] = table_word(CODE_LSET_DIRS, i_dir, DIR_BOTH);
      send_words_nxt[3] = interval_word(i_interval);
    end
    if (load_request) begin
      send_busy_nxt = 1'b1;
      send_request_nxt = 1'b1;
      send_words_nxt[0] = header_word(LSET_REQUEST, i_request_automatic, i_request_warm,
                                      i_cfg_master, i_request_tag);
      send_words_nxt[1] = table_word(CODE_LSET_ROLES, i_request_role, ROLE_OFF);
      send_words_nxt[2] = table_word(CODE_LSET_DIRS, i_request_dir, DIR_BOTH);
      send_words_nxt[3] = interval_word(i_request_interval);
    end

    // Repeat an unanswered request
    if (i_pending && !i_request_due && !(send_busy_r && send_request_r)) begin
      repeat_count_nxt = repeat_count_r + 1'b1;
      request_repeat   = repeat_count_r == '1;
    end
  end

  // Drop the words in hand at a reset of the far end's link domain
  // The retry layer drops the LSET row it is sending in the same cycle, and an
  // answer kept for later could be taken for one to the far end's new tags.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_far_reset) begin
      send_busy_r    <= 1'b0;
      send_request_r <= 1'b0;
      send_words_r   <= '0;
      repeat_count_r <= '0;
    end else begin
      send_busy_r    <= send_busy_nxt;
      send_request_r <= send_request_nxt;
      send_words_r   <= send_words_nxt;
      repeat_count_r <= repeat_count_nxt;
    end
  end

  assign o_answer_loaded  = load_answer;
  assign o_request_loaded = load_request;
  assign o_request_repeat = request_repeat;
  assign o_lset_valid     = send_busy_r;
  assign o_lset_words     = send_words_r;

`ifndef SYNTHESIS
  // Assertions
  a_lset_ready_when_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lset_ready |-> o_lset_valid);

  a_lset_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lset_valid && !i_lset_ready && !i_far_reset |=> o_lset_valid && $stable(
      o_lset_words
  ));
`endif

endmodule
