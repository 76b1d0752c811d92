// Lane set LSET receiver

module ldg_lane_set_lset_rx
  import ldg_pkg::*;
#(
    parameter int LANES = 4,
    parameter int TAG_BITS = 8,
    parameter int WARM_BITS = 12,
    parameter logic [WARM_BITS-1:0] JOIN_LIMIT = WARM_BITS'(2343)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_far_reset,

    // Received words
    input logic i_lset_valid,
    input logic [LSET_WORDS-1:0][WORD_BITS-1:0] i_lset_words,
    input logic i_cfg_master,

    // Table in force and own request
    input logic [LANES-1:0][1:0] i_role,
    input logic [LANES-1:0][1:0] i_dir,
    input logic i_pending,
    input logic i_request_automatic,
    input logic [LANES-1:0][1:0] i_request_role,
    input logic [LANES-1:0][1:0] i_request_dir,
    input logic [7:0] i_request_interval,
    input logic [TAG_BITS-1:0] i_request_tag,
    input logic i_switch_event,

    // Lane state
    input logic [LANES-1:0] i_up,
    input logic [LANES-1:0] i_down,

    // Decoded request or answer
    output logic o_answer_in,
    output logic o_answer_accept,
    output logic o_request_lost,
    output logic o_request_won,
    output logic o_far_switch,
    output logic [LANES-1:0][1:0] o_rx_roles,
    output logic [LANES-1:0][1:0] o_rx_dirs,
    output logic [7:0] o_rx_interval,
    output logic [TAG_BITS-1:0] o_rx_tag,
    output logic o_rx_automatic,
    output logic o_rx_warm,
    output logic o_join_busy,

    // Answer owed to the far end
    input logic i_answer_loaded,
    output logic o_answer_due,
    output logic o_far_accepted,
    output logic o_far_automatic,
    output logic o_far_warm,
    output logic [TAG_BITS-1:0] o_far_tag
);

  localparam int FIELD_BITS = 2 * LANES;

  typedef logic [LANES-1:0][1:0] field_t;
  typedef logic [LANES-1:0] map_t;
  typedef logic [TAG_BITS-1:0] tag_t;

  // Table helpers
  function automatic map_t role_is(field_t roles, lane_role_e role);
    map_t map;
    for (int lane = 0; lane < LANES; lane++) begin
      map[lane] = roles[lane] == role;
    end
    return map;
  endfunction

  function automatic map_t receiving(field_t dirs);
    map_t map;
    for (int lane = 0; lane < LANES; lane++) begin
      map[lane] = (dirs[lane] == DIR_BOTH) || (dirs[lane] == DIR_IN);
    end
    return map;
  endfunction

  // Swap outbound and inbound, for a table written at the far end
  function automatic field_t mirror(field_t dirs);
    field_t mirrored;
    for (int lane = 0; lane < LANES; lane++) begin
      unique case (dirs[lane])
        DIR_OUT: mirrored[lane] = DIR_IN;
        DIR_IN:  mirrored[lane] = DIR_OUT;
        default: mirrored[lane] = dirs[lane];
      endcase
    end
    return mirrored;
  endfunction

  // Direction a lane runs in, both for any lane that is not active
  function automatic field_t live_dirs(field_t roles, field_t dirs);
    field_t live;
    for (int lane = 0; lane < LANES; lane++) begin
      live[lane] = (roles[lane] == ROLE_ACTIVE) ? dirs[lane] : DIR_BOTH;
    end
    return live;
  endfunction

  // Lanes this end must receive on are up and deskewed
  function automatic logic lanes_ready(field_t roles, field_t dirs, map_t ready);
    return (role_is(roles, ROLE_ACTIVE) & receiving(dirs) & ~ready) == '0;
  endfunction

  // Last request from the far end
  logic seen_r;
  tag_t far_tag_r;
  logic far_accepted_r;
  logic far_automatic_r;
  logic far_warm_r;
  logic answer_due_r;
  logic seen_nxt;
  tag_t far_tag_nxt;
  logic far_accepted_nxt;
  logic far_automatic_nxt;
  logic far_warm_nxt;
  logic answer_due_nxt;

  // Automatic request from the far end held for a joining lane
  logic join_hold_r;
  tag_t join_tag_r;
  logic [WARM_BITS-1:0] join_timer_r;

  // Received words
  word_t rx_header;
  lset_op_e rx_op;
  logic rx_automatic;
  logic rx_master;
  logic rx_warm;
  tag_t rx_tag;
  field_t rx_roles;
  field_t rx_dirs;
  logic [7:0] rx_interval;
  logic rx_words_ok;
  logic request_in;
  logic answer_in;
  logic far_wins;
  logic [2*FIELD_BITS+7:0] rx_key;
  logic [2*FIELD_BITS+7:0] own_key;
  logic same_kind;
  logic far_lower;
  logic joint;
  logic far_ready;
  map_t rx_joining;
  logic rx_removes;
  logic join_expired;
  logic join_wait;
  logic join_busy;
  logic join_hold;
  logic request_lost;
  logic request_won;
  logic same_failure;
  logic far_switch;

  // Decode received LSET words
  assign rx_header = i_lset_words[0];
  assign rx_op = lset_op_e'(rx_header[9:8]);
  assign rx_automatic = rx_header[10];
  assign rx_master = rx_header[11];
  assign rx_warm = rx_header[12];
  assign rx_tag = rx_header[23:16];
  assign rx_roles = i_lset_words[1][8+:FIELD_BITS];
  assign rx_dirs = mirror(live_dirs(rx_roles, i_lset_words[2][8+:FIELD_BITS]));
  assign rx_interval = i_lset_words[3][15:8];
  assign rx_words_ok = i_lset_valid && (rx_header[7:0] == CODE_LSET) &&
      (i_lset_words[1][7:0] == CODE_LSET_ROLES) && (i_lset_words[2][7:0] == CODE_LSET_DIRS) &&
      (i_lset_words[3][7:0] == CODE_LSET_INTERVAL);
  assign request_in = rx_words_ok && (rx_op == LSET_REQUEST);
  assign answer_in = rx_words_ok && i_pending && (rx_tag == i_request_tag) &&
      ((rx_op == LSET_ACCEPT) || (rx_op == LSET_REFUSE));

  // Settle a collision, automatic first, then the master
  // With equal master bits the lower table wins, then the lower tag, both
  // compared as sent, so both ends pick the same winner. The interval is the
  // lowest field of a table. Two automatic
  // requests that also tie on the tag and name the same table are both
  // accepted, which commits one table and one tag at both ends.
  assign rx_key = {rx_roles, live_dirs(rx_roles, i_lset_words[2][8+:FIELD_BITS]), rx_interval};
  assign own_key = {i_request_role, live_dirs(i_request_role, i_request_dir), i_request_interval};
  assign same_kind = rx_automatic == i_request_automatic;
  assign far_lower = (rx_key < own_key) || ((rx_key == own_key) && (rx_tag < i_request_tag));
  assign joint = rx_automatic && i_request_automatic && (rx_key == own_key) &&
      (rx_tag == i_request_tag) && (rx_roles == i_request_role) &&
      (rx_dirs == live_dirs(
      i_request_role, i_request_dir
  ));
  assign same_failure = rx_automatic && i_request_automatic && (rx_roles == i_request_role) &&
      (rx_dirs == live_dirs(
      i_request_role, i_request_dir
  )) && (rx_interval == i_request_interval);
  assign far_wins = (rx_automatic && !i_request_automatic) ||
      (same_kind && (rx_master != i_cfg_master) && rx_master) ||
      (same_kind && (rx_master == i_cfg_master) && (far_lower || joint));

  assign far_ready = lanes_ready(rx_roles, rx_dirs, i_up);

  // Hold an automatic request that adds a lane not yet deskewed here
  // A request that removes an active lane is a failure and is answered at once,
  // so a hot-spare takeover never waits here. A held request is taken anyway
  // once this end has a failure of its own or the bound has passed, so failure
  // handling never waits behind a lane that does not deskew. Two joint
  // requests are accepted at once, because the far end accepts this end's.
  assign rx_joining = role_is(
      rx_roles, ROLE_ACTIVE
  ) & receiving(
      rx_dirs
  ) & ~(role_is(
      i_role, ROLE_ACTIVE
  ) & receiving(
      i_dir
  ));
  assign rx_removes = (role_is(i_role, ROLE_ACTIVE) & ~role_is(rx_roles, ROLE_ACTIVE)) != '0;
  assign join_expired = join_hold_r && (rx_tag == join_tag_r) && (join_timer_r == JOIN_LIMIT);
  assign join_wait = rx_automatic && !rx_removes && ((rx_joining & ~i_up) != '0) &&
      (i_down == '0) && !join_expired && !(i_pending && joint);
  assign join_busy = join_hold_r && (join_timer_r != JOIN_LIMIT);

  // Answer a request from the far end
  // A held request gets no answer, and its next copy is judged afresh.
  always_comb begin
    seen_nxt = seen_r;
    far_tag_nxt = far_tag_r;
    far_accepted_nxt = far_accepted_r;
    far_automatic_nxt = far_automatic_r;
    far_warm_nxt = far_warm_r;
    answer_due_nxt = answer_due_r;
    request_lost = 1'b0;
    request_won = 1'b0;
    far_switch = 1'b0;
    join_hold = 1'b0;

    // Clear the answer once the sender has it
    if (i_answer_loaded) begin
      answer_due_nxt = 1'b0;
    end

    if (request_in) begin
      if (seen_r && (rx_tag == far_tag_r)) begin
        answer_due_nxt = 1'b1;
      end else if (i_pending && !far_wins) begin
        answer_due_nxt = 1'b1;
        seen_nxt = 1'b1;
        far_tag_nxt = rx_tag;
        far_automatic_nxt = rx_automatic;
        far_warm_nxt = rx_warm;
        far_accepted_nxt = 1'b0;

        // Report a win over the far end's request for the same table, or over
        // its manual request, which the own automatic request beats there too
        request_won = same_failure || (i_request_automatic && !rx_automatic);
      end else begin
        request_lost = i_pending;
        if (join_wait) begin
          join_hold = 1'b1;
        end else begin
          answer_due_nxt = 1'b1;
          seen_nxt = 1'b1;
          far_tag_nxt = rx_tag;
          far_automatic_nxt = rx_automatic;
          far_warm_nxt = rx_warm;
          far_accepted_nxt = rx_automatic || far_ready;
          far_switch = rx_automatic || far_ready;
        end
      end
    end
  end

  // Forget the far end's last request when its link domain resets, because
  // its tags start again from the first
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_far_reset) begin
      seen_r          <= 1'b0;
      far_tag_r       <= '0;
      far_accepted_r  <= 1'b0;
      far_automatic_r <= 1'b0;
      far_warm_r      <= 1'b0;
      answer_due_r    <= 1'b0;
    end else begin
      seen_r          <= seen_nxt;
      far_tag_r       <= far_tag_nxt;
      far_accepted_r  <= far_accepted_nxt;
      far_automatic_r <= far_automatic_nxt;
      far_warm_r      <= far_warm_nxt;
      answer_due_r    <= answer_due_nxt;
    end
  end

  // Time a held request from its first copy
  // Any answered request or switch ends the hold. A new tag starts it again.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_far_reset) begin
      join_hold_r  <= 1'b0;
      join_tag_r   <= '0;
      join_timer_r <= '0;
    end else if (join_hold && (!join_hold_r || (rx_tag != join_tag_r))) begin
      join_hold_r  <= 1'b1;
      join_tag_r   <= rx_tag;
      join_timer_r <= '0;
    end else if (i_switch_event || (request_in && !join_hold)) begin
      join_hold_r <= 1'b0;
    end else if (join_busy) begin
      join_timer_r <= join_timer_r + 1'b1;
    end
  end

  assign o_answer_in     = answer_in;
  assign o_answer_accept = answer_in && (rx_op == LSET_ACCEPT);
  assign o_request_lost  = request_lost;
  assign o_request_won   = request_won;
  assign o_far_switch    = far_switch;
  assign o_rx_roles      = rx_roles;
  assign o_rx_dirs       = rx_dirs;
  assign o_rx_interval   = rx_interval;
  assign o_rx_tag        = rx_tag;
  assign o_rx_automatic  = rx_automatic;
  assign o_rx_warm       = rx_warm;
  assign o_join_busy     = join_busy;
  assign o_answer_due    = answer_due_r;
  assign o_far_accepted  = far_accepted_r;
  assign o_far_automatic = far_automatic_r;
  assign o_far_warm      = far_warm_r;
  assign o_far_tag       = far_tag_r;

  // Bytes outside the decoded fields carry the CRC-8 that the receiver has
  // already checked
  logic unused_inputs;
  assign unused_inputs = ^{
    rx_header[31:24],
    rx_header[15:13],
    i_lset_words[1][31:8+FIELD_BITS],
    i_lset_words[2][31:8+FIELD_BITS],
    i_lset_words[3][31:16]
  };

`ifndef SYNTHESIS
  // Assertions
  a_join_hold_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) join_timer_r <= JOIN_LIMIT);

  a_join_accepted_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      request_in && far_switch && rx_automatic && !rx_removes && (i_down == '0) &&
      !join_expired && !(i_pending && joint) |-> (rx_joining & ~i_up) == '0);

  a_join_no_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      join_hold && !answer_due_r && !i_far_reset |=> !answer_due_r);
`endif

endmodule
