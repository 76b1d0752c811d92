// VC buffer session, user side

module ldg_vc_session_user #(
    parameter int LOW_CYCLES = 8
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_link_rst_n,
    input  logic i_ack,
    input  logic i_hold,
    output logic o_req,
    output logic o_open,
    output logic o_up,
    output logic o_rebase,
    output logic o_rebase_start,
    output logic o_link_down
);

  localparam int LOW_BITS = $clog2(LOW_CYCLES + 1);
  localparam logic [LOW_BITS-1:0] LOW_DONE = LOW_BITS'(LOW_CYCLES);

  typedef enum logic [1:0] {
    USER_DOWN = 2'd0,
    USER_UP   = 2'd1,
    USER_OPEN = 2'd2
  } user_state_e;

  user_state_e state_r;
  user_state_e state_nxt;
  logic [LOW_BITS-1:0] low_count_r;
  logic low_done;
  logic req_r;
  logic rebase_r;
  logic ack;
  logic link_in_reset;

  // Synchronize the link side's acknowledge and reset
  // The acknowledge resets to "link open" so that no re-base starts from a
  // value seen while this side was in reset. The reset synchronizer runs
  // through this side's reset, so that o_link_down tells a reset of both
  // domains, as at power-up, from a reset of this domain alone.
  ldg_sync #(
      .WIDTH(1),
      .STAGES(2),
      .RESET_VALUE(1'b1)
  ) u_ack_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (i_ack),
      .o_data (ack)
  );

  ldg_sync #(
      .WIDTH(1),
      .STAGES(2),
      .RESET_VALUE(1'b1)
  ) u_link_reset_sync (
      .i_clk  (i_clk),
      .i_rst_n(1'b1),
      .i_data (!i_link_rst_n),
      .o_data (link_in_reset)
  );

  assign o_link_down = link_in_reset;

  // Hold the request low long enough for the link side to see it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_count_r <= '0;
    end else if (state_r != USER_DOWN || ack || link_in_reset) begin
      low_count_r <= '0;
    end else if (!low_done) begin
      low_count_r <= low_count_r + 1'b1;
    end
  end

  assign low_done = (low_count_r == LOW_DONE);

  // Step the session
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      USER_DOWN: begin
        if (!ack && !link_in_reset && low_done && !i_hold) begin
          state_nxt = USER_UP;
        end
      end
      USER_UP: begin
        if (link_in_reset) begin
          state_nxt = USER_DOWN;
        end else if (ack) begin
          state_nxt = USER_OPEN;
        end
      end
      USER_OPEN: begin
        if (link_in_reset || !ack) begin
          state_nxt = USER_DOWN;
        end
      end
      default: state_nxt = USER_DOWN;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= USER_DOWN;
      req_r   <= 1'b0;
    end else begin
      state_r <= state_nxt;
      req_r   <= (state_nxt != USER_DOWN);
    end
  end

  assign o_req = req_r;
  assign o_open = (state_r == USER_OPEN);
  assign o_up = (state_r == USER_UP);
  // Re-base only while the link side is known to be closed
  // The crossing counts of a buffer are cleared by this strobe, never by a
  // reset of one domain, and the ports open only after the link side has
  // re-based too and acknowledged.
  assign o_rebase = (state_r == USER_DOWN) && !ack;

  // Mark the first cycle of each re-base
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rebase_r <= 1'b0;
    end else begin
      rebase_r <= o_rebase;
    end
  end

  assign o_rebase_start = o_rebase && !rebase_r;

`ifndef SYNTHESIS
  // Ports open only while requesting
  a_open_requesting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_open |-> o_req)
  else $error("user side open without a request");

  // Re-base only while closed
  a_rebase_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rebase |-> !o_open && !o_up)
  else $error("user side re-based while requesting");
`endif

endmodule
