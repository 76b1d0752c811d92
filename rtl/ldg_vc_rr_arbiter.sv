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
`endif

endmodule
