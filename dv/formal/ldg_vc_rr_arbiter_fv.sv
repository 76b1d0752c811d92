// Round-robin arbiter proof harness

module ldg_vc_rr_arbiter_fv #(
    parameter int REQUESTERS = 5,
    parameter int INDEX_BITS = $clog2(REQUESTERS)
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic [REQUESTERS-1:0] i_request,
    input logic                  i_take,
    input logic [INDEX_BITS-1:0] i_watched
);

  logic                  valid;
  logic [INDEX_BITS-1:0] index;
  logic                  started_r = 1'b0;
  logic [INDEX_BITS-1:0] watched_r;
  logic [           3:0] passed_r;

  ldg_vc_rr_arbiter #(
      .REQUESTERS(REQUESTERS)
  ) u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_request(i_request),
      .i_take   (i_take),
      .o_valid  (valid),
      .o_index  (index)
  );

  // Start from reset and watch one requester chosen at the start
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!started_r) begin
      watched_r <= i_watched;
    end
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    assume (i_watched < REQUESTERS);
  end

  // Count grants to others while the watched requester waits
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_request[watched_r] || (i_take && valid && index == watched_r)) begin
      passed_r <= '0;
    end else if (i_take && valid) begin
      passed_r <= passed_r + 4'd1;
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      a_grant_requested : assert (!valid || i_request[index]);
      a_grant_when_requested : assert (!(|i_request) || valid);
      a_index_range : assert (index < REQUESTERS);
      a_wait_bound : assert (passed_r < REQUESTERS);
    end
  end

endmodule
