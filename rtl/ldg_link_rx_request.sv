// ACK, NACK and FCT requests

module ldg_link_rx_request
  import ldg_pkg::*;
#(
    parameter int VCS = 4
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_reset,
    input logic i_link_up,
    input logic [7:0] i_ack_gap,
    input logic [7:0] i_nack_repeat,
    input logic [11:0] i_recovery_timeout,
    input logic [11:0] i_fct_refresh,
    input logic [5:0] i_frame_rows,

    // Receiver state
    input  seq_t      i_expected,
    input  logic      i_ack_due,
    input  logic      i_recovering,
    input  logic      i_recovery_start,
    input  recovery_t i_recovery,
    input  logic      i_storing,
    output logic      o_recovery_timeout,

    // Requests to the transmitter
    output logic      o_ack_request,
    output seq_t      o_ack_seq,
    input  logic      i_ack_taken,
    output logic      o_nack_request,
    output seq_t      o_nack_seq,
    output recovery_t o_nack_recovery,
    input  logic      i_nack_taken,
    output logic      o_fct_request,
    output vc_t       o_fct_vc,
    output credit_t   o_fct_limit,
    input  logic      i_fct_taken,

    input credit_t [VCS-1:0] i_credit_limit
);

  logic ack_due_r;
  logic [7:0] ack_gap_r;
  logic nack_request_r;
  logic [7:0] repeat_r;
  logic [11:0] timeout_r;
  logic timeout_hit;
  logic link_up_r;
  logic [11:0] refresh_r;
  logic refresh_hit;
  logic [VCS-1:0] due_r;
  logic [VCS-1:0] due_nxt;
  logic [VCS-1:0] sent_mask;
  credit_t [VCS-1:0] last_sent_r;
  logic fct_request_r;
  vc_t fct_vc_r;
  credit_t fct_limit_r;
  logic [VCS-1:0] candidates;
  vc_t first_candidate;

  // Credit limit of one VC
  function automatic credit_t limit_of(credit_t [VCS-1:0] limits, vc_t vc);
    credit_t value;
    value = '0;
    for (int index = 0; index < VCS; index++) begin
      if (vc == vc_t'(index)) begin
        value = limits[index];
      end
    end
    return value;
  endfunction

  // ACK when E moved or a duplicate came, spaced by the ACK gap
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      ack_due_r <= 1'b0;
      ack_gap_r <= '0;
    end else begin
      if (i_ack_due) begin
        ack_due_r <= 1'b1;
      end else if (i_ack_taken) begin
        ack_due_r <= 1'b0;
      end
      if (i_ack_taken) begin
        ack_gap_r <= 8'd1;
      end else if (ack_gap_r != 8'hFF) begin
        ack_gap_r <= ack_gap_r + 8'd1;
      end
    end
  end

  assign o_ack_request = ack_due_r && (ack_gap_r >= i_ack_gap);
  assign o_ack_seq = i_expected;

  // NACK at the start of each recovery and again every NACK_REPEAT cycles
  assign timeout_hit = i_recovering && !i_storing && (timeout_r >= i_recovery_timeout);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      nack_request_r <= 1'b0;
      repeat_r <= '0;
      timeout_r <= '0;
    end else begin
      if (i_recovery_start) begin
        nack_request_r <= 1'b1;
        repeat_r <= 8'd1;
        timeout_r <= 12'd1;
      end else if (i_recovering) begin
        if (repeat_r >= i_nack_repeat) begin
          nack_request_r <= 1'b1;
          repeat_r <= 8'd1;
        end else begin
          if (i_nack_taken) begin
            nack_request_r <= 1'b0;
          end
          repeat_r <= repeat_r + 8'd1;
        end
        if (!i_storing) begin
          timeout_r <= timeout_r + 12'd1;
        end
      end else begin
        nack_request_r <= 1'b0;
        repeat_r <= '0;
        timeout_r <= '0;
      end
    end
  end

  assign o_recovery_timeout = timeout_hit;
  // Withdraw a NACK not yet sent when the recovery ends
  assign o_nack_request = nack_request_r && i_recovering;
  assign o_nack_seq = i_expected;
  assign o_nack_recovery = i_recovery;

  // Refresh every VC once per FCT_REFRESH cycles
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      refresh_r <= '0;
      link_up_r <= 1'b0;
    end else begin
      link_up_r <= i_link_up;
      refresh_r <= refresh_hit ? '0 : refresh_r + 12'd1;
    end
  end

  assign refresh_hit = refresh_r >= i_fct_refresh;

  // A VC is due when its limit moved by a frame, at a refresh or at link up
  for (genvar vc = 0; vc < VCS; vc++) begin : g_due
    logic moved;

    assign sent_mask[vc] = i_fct_taken && (fct_vc_r == vc_t'(vc));
    assign moved = credit_t'(i_credit_limit[vc] - last_sent_r[vc]) >= credit_t'(i_frame_rows);
    assign due_nxt[vc] = !sent_mask[vc] &&
        (due_r[vc] || moved || refresh_hit || (i_link_up && !link_up_r));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        due_r[vc] <= 1'b0;
        last_sent_r[vc] <= '0;
      end else if (i_link_reset) begin
        due_r[vc] <= 1'b1;
        last_sent_r[vc] <= '0;
      end else begin
        due_r[vc] <= due_nxt[vc];
        if (sent_mask[vc]) begin
          last_sent_r[vc] <= fct_limit_r;
        end
      end
    end
  end

  // Offer the lowest due VC with its newest limit
  assign candidates = due_r & ~sent_mask;

  always_comb begin
    first_candidate = '0;
    for (int vc = VCS - 1; vc >= 0; vc--) begin
      if (candidates[vc]) begin
        first_candidate = vc_t'(vc);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      fct_request_r <= 1'b0;
      fct_vc_r <= '0;
      fct_limit_r <= '0;
    end else if (!fct_request_r || i_fct_taken) begin
      fct_request_r <= |candidates;
      fct_vc_r <= first_candidate;
      fct_limit_r <= limit_of(i_credit_limit, first_candidate);
    end else begin
      fct_limit_r <= limit_of(i_credit_limit, fct_vc_r);
    end
  end

  assign o_fct_request = fct_request_r;
  assign o_fct_vc = fct_vc_r;
  assign o_fct_limit = fct_limit_r;

`ifndef SYNTHESIS
  // Requests stay up until taken
  a_nack_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      o_nack_request && !i_nack_taken |=> o_nack_request || !i_recovering)
  else $error("NACK request dropped before it was taken");

  a_fct_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      o_fct_request && !i_fct_taken |=> o_fct_request && $stable(
      o_fct_vc
  ))
  else $error("FCT request changed VC before it was taken");

  // The limit sent for a VC never goes back between link resets
  credit_t sent_before;
  credit_t rise;
  assign sent_before = limit_of(last_sent_r, fct_vc_r);
  assign rise = fct_limit_r - sent_before;

  a_fct_rises :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      i_fct_taken |-> !rise[CREDIT_BITS-1])
  else $error("FCT for VC %0d went back from %0d to %0d", fct_vc_r, sent_before, fct_limit_r);

  // Taken only while requested
  a_taken_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      (!i_ack_taken || o_ack_request) && (!i_nack_taken || o_nack_request) &&
      (!i_fct_taken || o_fct_request))
  else $error("request taken while not raised");
`endif

endmodule
