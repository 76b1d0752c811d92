// Bundle crossing

// The bundle crosses with a four-phase level handshake. The source loads the
// data register and raises the request, the destination captures the data on
// the rising request and echoes the request level back as acknowledge, and
// the source drops the request on acknowledge and accepts the next bundle once
// the acknowledge has fallen. A toggle handshake is not used because its phase
// can't be realigned after a reset of one side alone without a spurious or
// repeated transfer.
//
// A source reset drops the request and closes o_src_ready. A bundle whose
// request the destination had already seen is delivered once. A bundle it
// had not seen is delivered once or lost, and neither side is told. After
// the reset o_src_ready stays low for SETTLE_CYCLES and then until the
// acknowledge reads low, so the data register never changes while the
// destination may still capture it. SETTLE_CYCLES must cover STAGES + 1
// destination cycles plus STAGES source cycles.
//
// A destination reset closes o_dst_valid and blocks the capture, but the
// request synchronizer and the acknowledge keep following the request, so
// the source sees no acknowledge edge that the request did not cause. A
// bundle whose request rises into the destination while it is in reset is
// lost, and the source counts it as delivered.

module ldg_cdc_bundle #(
    parameter int WIDTH = 32,
    parameter int SETTLE_CYCLES = 16
) (
    input  logic             i_src_clk,
    input  logic             i_src_rst_n,
    input  logic             i_src_valid,
    output logic             o_src_ready,
    input  logic [WIDTH-1:0] i_src_data,
    input  logic             i_dst_clk,
    input  logic             i_dst_rst_n,
    output logic             o_dst_valid,
    output logic [WIDTH-1:0] o_dst_data
);

  localparam int STAGES = 2;
  localparam int SETTLE_BITS = $clog2(SETTLE_CYCLES + 1);
  localparam logic [SETTLE_BITS-1:0] SETTLE_DONE = SETTLE_BITS'(SETTLE_CYCLES);

  logic                   src_request_r;
  logic                   src_acknowledge;
  logic [SETTLE_BITS-1:0] src_settle_r;
  logic                   src_settled;
  logic [      WIDTH-1:0] src_data_r;
  logic                   src_accept;

  logic                   dst_request;
  logic                   dst_acknowledge_r;
  logic                   dst_capture;
  logic                   dst_valid_r;
  logic [      WIDTH-1:0] dst_data_r;

  // Source side

  // Wait after reset until an old request has left the destination
  always_ff @(posedge i_src_clk) begin
    if (!i_src_rst_n) begin
      src_settle_r <= '0;
    end else if (!src_settled) begin
      src_settle_r <= src_settle_r + 1'b1;
    end
  end

  assign src_settled = (src_settle_r == SETTLE_DONE);
  assign o_src_ready = i_src_rst_n && src_settled && !src_request_r && !src_acknowledge;
  assign src_accept  = i_src_valid && o_src_ready;

  // Raise the request with the data, drop it on acknowledge
  always_ff @(posedge i_src_clk) begin
    if (!i_src_rst_n) begin
      src_request_r <= 1'b0;
    end else if (src_accept) begin
      src_request_r <= 1'b1;
    end else if (src_acknowledge) begin
      src_request_r <= 1'b0;
    end
  end

  // Hold the bundle
  // The data register has no reset, so it stays stable while a request
  // dropped by a source reset may still be captured.
  always_ff @(posedge i_src_clk) begin
    if (src_accept) begin
      src_data_r <= i_src_data;
    end
  end

  ldg_sync #(
      .WIDTH(1),
      .STAGES(STAGES),
      .RESET_VALUE(1'b0)
  ) u_acknowledge_sync (
      .i_clk  (i_src_clk),
      .i_rst_n(i_src_rst_n),
      .i_data (dst_acknowledge_r),
      .o_data (src_acknowledge)
  );

  // Destination side

  // Keep the echo path out of reset
  // The request synchronizer and the acknowledge run through a destination
  // reset and settle within STAGES + 1 cycles, so that the reset can't make a
  // false acknowledge edge.
  ldg_sync #(
      .WIDTH(1),
      .STAGES(STAGES),
      .RESET_VALUE(1'b0)
  ) u_request_sync (
      .i_clk  (i_dst_clk),
      .i_rst_n(1'b1),
      .i_data (src_request_r),
      .o_data (dst_request)
  );

  always_ff @(posedge i_dst_clk) begin
    dst_acknowledge_r <= dst_request;
  end

  assign dst_capture = dst_request && !dst_acknowledge_r;

  // Pulse valid with the captured bundle
  always_ff @(posedge i_dst_clk) begin
    if (!i_dst_rst_n) begin
      dst_valid_r <= 1'b0;
    end else begin
      dst_valid_r <= dst_capture;
    end
  end

  always_ff @(posedge i_dst_clk) begin
    if (dst_capture && i_dst_rst_n) begin
      dst_data_r <= src_data_r;
    end
  end

  assign o_dst_valid = dst_valid_r && i_dst_rst_n;
  assign o_dst_data  = dst_data_r;

  // Parameter checks
  if (SETTLE_CYCLES < STAGES + 2) begin : g_settle_check
    $error("ldg_cdc_bundle needs SETTLE_CYCLES of at least STAGES + 2");
  end

`ifndef SYNTHESIS
  // No acceptance during reset or while busy
  a_src_ready_idle :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n) o_src_ready |-> !src_request_r)
  else $error("source ready while a request is pending");

  // Request holds until acknowledged
  a_src_request_held :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n)
      src_request_r && !src_acknowledge |=> src_request_r)
  else $error("request dropped before acknowledge");

  // Data stable while requesting
  a_src_data_stable :
  assert property (@(posedge i_src_clk) disable iff (!i_src_rst_n) src_request_r |=> $stable(
      src_data_r
  ))
  else $error("bundle changed while requested");

  // Destination pulses are single cycles
  a_dst_pulse :
  assert property (@(posedge i_dst_clk) disable iff (!i_dst_rst_n) o_dst_valid |=> !o_dst_valid)
  else $error("destination valid longer than one cycle");
`endif

endmodule
