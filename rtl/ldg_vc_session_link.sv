// VC buffer session, link side

module ldg_vc_session_link #(
    parameter int SETTLE_CYCLES = 8
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_req,
    input  logic i_flush_done,
    input  logic i_rebase_done,
    output logic o_ack,
    output logic o_open,
    output logic o_flush,
    output logic o_flush_settled,
    output logic o_release,
    output logic o_user_back,
    output logic o_settle_start
);

  localparam int SETTLE_BITS = $clog2(SETTLE_CYCLES + 1);
  localparam logic [SETTLE_BITS-1:0] SETTLE_DONE = SETTLE_BITS'(SETTLE_CYCLES);

  typedef enum logic [2:0] {
    LINK_DOWN   = 3'd0,
    LINK_WAIT   = 3'd1,
    LINK_SETTLE = 3'd2,
    LINK_OPEN   = 3'd3,
    LINK_FLUSH  = 3'd4
  } link_state_e;

  link_state_e state_r;
  link_state_e state_nxt;
  logic [SETTLE_BITS-1:0] settle_count_r;
  logic settled;
  logic ack_r;
  logic req;

  // Synchronize the user side's request
  // Resets to "requesting" so that a request level seen before this side's
  // reset is not taken as the user side closing.
  ldg_sync #(
      .WIDTH(1),
      .STAGES(2),
      .RESET_VALUE(1'b1)
  ) u_req_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (i_req),
      .o_data (req)
  );

  // Count settling cycles in SETTLE and FLUSH
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settle_count_r <= '0;
    end else if (state_r != state_nxt) begin
      settle_count_r <= '0;
    end else if (!settled) begin
      settle_count_r <= settle_count_r + 1'b1;
    end
  end

  assign settled = (settle_count_r == SETTLE_DONE);

  // Step the session
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      LINK_DOWN: begin
        if (!req) begin
          state_nxt = LINK_WAIT;
        end
      end
      LINK_WAIT: begin
        if (req && i_rebase_done) begin
          state_nxt = LINK_SETTLE;
        end
      end
      LINK_SETTLE: begin
        if (!req) begin
          state_nxt = LINK_DOWN;
        end else if (settled) begin
          state_nxt = LINK_OPEN;
        end
      end
      LINK_OPEN: begin
        if (!req) begin
          state_nxt = LINK_FLUSH;
        end
      end
      LINK_FLUSH: begin
        if (settled && i_flush_done) begin
          state_nxt = LINK_DOWN;
        end
      end
      default: state_nxt = LINK_DOWN;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= LINK_DOWN;
      ack_r   <= 1'b0;
    end else begin
      state_r <= state_nxt;
      ack_r   <= (state_nxt == LINK_OPEN) || (state_nxt == LINK_FLUSH);
    end
  end

  assign o_ack = ack_r;
  assign o_open = (state_r == LINK_OPEN);
  assign o_flush = (state_r == LINK_FLUSH);
  assign o_flush_settled = (state_r == LINK_FLUSH) && settled;
  // Release only out of reset
  // A reset that begins as the user side drops its request would otherwise
  // release in its first cycle, with the crossings held out of that reset.
  assign o_release = i_rst_n && (state_r == LINK_DOWN) && !req;
  assign o_user_back = (state_r == LINK_WAIT) && req;
  assign o_settle_start = (state_r == LINK_WAIT) && (state_nxt == LINK_SETTLE);

`ifndef SYNTHESIS
  // Acknowledge only while open or flushing
  a_ack_state :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ack == ((state_r == LINK_OPEN) || (state_r == LINK_FLUSH)))
  else $error("link acknowledge out of step with its state");

  // A flush ends only after its settling time
  a_flush_settled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == LINK_FLUSH) && (state_nxt == LINK_DOWN) |-> settled)
  else $error("flush ended before the crossings settled");
`endif

endmodule
