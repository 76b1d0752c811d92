// Round-robin arbiter

module ldg_vc_rr_arbiter #(
    parameter int REQUESTERS = 4,
    parameter int INDEX_BITS = (REQUESTERS > 1) ? $clog2(REQUESTERS) : 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic [REQUESTERS-1:0] i_request,
    input  logic                  i_take,
    output logic                  o_valid,
    output logic [INDEX_BITS-1:0] o_index
);

  logic [INDEX_BITS-1:0] last_r;

  // Search from the requester after the last one served
  always_comb begin
    int candidate;
    o_valid = 1'b0;
    o_index = '0;
    for (int offset = 1; offset <= REQUESTERS; offset++) begin
      candidate = int'(last_r) + offset;
      if (candidate >= REQUESTERS) begin
        candidate = candidate - REQUESTERS;
      end
      if (!o_valid && i_request[candidate]) begin
        o_valid = 1'b1;
        o_index = INDEX_BITS'(candidate);
      end
    end
  end

  // Remember the one served
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= INDEX_BITS'(REQUESTERS - 1);
    end else if (i_take && o_valid) begin
      last_r <= o_index;
    end
  end

`ifndef SYNTHESIS
  // Grants go to requesters
  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> i_request[o_index])
  else $error("grant without a request");

  a_grant_when_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_request) |-> o_valid)
  else $error("requests left without a grant");

  a_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(o_index) < REQUESTERS)
  else $error("grant index %0d out of range", o_index);

  // Count the grants to others while each requester keeps asking
  int passed_r[REQUESTERS];

  for (genvar requester = 0; requester < REQUESTERS; requester++) begin : g_wait_check
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_request[requester] ||
          (i_take && o_valid && int'(o_index) == requester)) begin
        passed_r[requester] <= 0;
      end else if (i_take && o_valid) begin
        passed_r[requester] <= passed_r[requester] + 1;
      end
    end

    // A requester is passed over at most REQUESTERS - 1 times
    a_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) passed_r[requester] < REQUESTERS)
    else $error("requester %0d passed over %0d times", requester, passed_r[requester]);
  end
`endif

endmodule
