// Transmit credit against the far receive region

module ldg_tb_credit_check
  import ldg_pkg::*;
#(
    parameter int VCS = 4,
    parameter int REGION_ROWS = 1024,
    parameter int OPEN_FRAMES = 3
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_link_reset,
    input logic              i_reserve_valid,
    input vc_t               i_reserve_vc,
    input logic    [    5:0] i_reserve_rows,
    input logic              i_refund_valid,
    input vc_t               i_refund_vc,
    input logic    [    5:0] i_refund_rows,
    input credit_t [VCS-1:0] i_limit,
    input credit_t [VCS-1:0] i_charged
);

  localparam int COUNT_BITS = $clog2(OPEN_FRAMES + 1);

  logic    [COUNT_BITS-1:0] open_count_r  [VCS];
  logic    [COUNT_BITS-1:0] open_count_nxt[VCS];
  logic    [           5:0] open_queue_r  [VCS] [OPEN_FRAMES];
  logic    [           5:0] open_queue_nxt[VCS] [OPEN_FRAMES];
  credit_t                  open_rows_r   [VCS];
  credit_t                  open_rows_nxt [VCS];
  logic    [       VCS-1:0] reserve;
  logic    [       VCS-1:0] refund;
  logic    [       VCS-1:0] queue_full;
  credit_t                  held          [VCS];
  int                       peak_held     [VCS];
  int                       peak_open     [VCS];
  int                       whole_refunds [VCS];
  bit                       reset_seen;

  // Queue each VC's reservations until their refunds
  // A VC's frames end in order, so a refund belongs to the oldest open frame.
  always_comb begin
    for (int vc = 0; vc < VCS; vc++) begin
      int count;
      reserve[vc] = i_reserve_valid && i_reserve_vc == vc_t'(vc);
      refund[vc] = i_refund_valid && i_refund_vc == vc_t'(vc);
      count = int'(open_count_r[vc]);
      open_queue_nxt[vc] = open_queue_r[vc];
      open_rows_nxt[vc] = open_rows_r[vc];

      // Close the oldest open frame
      if (refund[vc] && count != 0) begin
        open_rows_nxt[vc] = open_rows_nxt[vc] - credit_t'(open_queue_r[vc][0]);
        for (int slot = 0; slot < OPEN_FRAMES - 1; slot++) begin
          open_queue_nxt[vc][slot] = open_queue_r[vc][slot+1];
        end
        count--;
      end

      // Open a frame behind the others
      queue_full[vc] = reserve[vc] && count == OPEN_FRAMES;
      if (reserve[vc] && !queue_full[vc]) begin
        open_rows_nxt[vc] = open_rows_nxt[vc] + credit_t'(i_reserve_rows);
        open_queue_nxt[vc][count] = i_reserve_rows;
        count++;
      end
      open_count_nxt[vc] = COUNT_BITS'(count);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int vc = 0; vc < VCS; vc++) begin
      if (!i_rst_n || i_link_reset) begin
        open_count_r[vc] <= '0;
        open_rows_r[vc]  <= '0;
        for (int slot = 0; slot < OPEN_FRAMES; slot++) begin
          open_queue_r[vc][slot] <= '0;
        end
      end else begin
        open_count_r[vc] <= open_count_nxt[vc];
        open_queue_r[vc] <= open_queue_nxt[vc];
        open_rows_r[vc]  <= open_rows_nxt[vc];
      end
    end
  end

  // Keep the most credit and open frames of each VC, and its whole refunds, for the report
  // Count only after the first reset, because the flops start from random values.
  initial begin
    reset_seen = 1'b0;
    for (int vc = 0; vc < VCS; vc++) begin
      peak_held[vc] = 0;
      peak_open[vc] = 0;
      whole_refunds[vc] = 0;
    end
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_seen <= 1'b1;
    end
    if (reset_seen && i_rst_n && !i_link_reset) begin
      for (int vc = 0; vc < VCS; vc++) begin
        if (int'(held[vc]) > peak_held[vc]) begin
          peak_held[vc] <= int'(held[vc]);
        end
        if (int'(open_count_r[vc]) > peak_open[vc]) begin
          peak_open[vc] <= int'(open_count_r[vc]);
        end
        if (refund[vc] && open_count_r[vc] != '0 && i_refund_rows == open_queue_r[vc][0]) begin
          whole_refunds[vc] <= whole_refunds[vc] + 1;
        end
      end
    end
  end

  final begin : report
    for (int vc = 0; vc < VCS; vc++) begin
      $display("%m: VC %0d held up to %0d of %0d rows, up to %0d frames open, %0d whole refunds",
               vc, peak_held[vc], REGION_ROWS, peak_open[vc], whole_refunds[vc]);
    end
  end

  for (genvar vc = 0; vc < VCS; vc++) begin : g_check
    credit_t available;

    // Add the rows still reserved by open frames to the credit left
    assign available = i_limit[vc] - i_charged[vc];
    assign held[vc]  = available + open_rows_r[vc];

    // Credit never passes the receive region, open frames included
    a_in_region :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
        available <= held[vc] && held[vc] <= credit_t'(REGION_ROWS))
    else
      $error(
          "VC %0d holds %0d rows of credit and open frames, past its receive region of %0d",
          vc,
          held[vc],
          REGION_ROWS
      );

    // Every refund closes an open frame and returns no more than it reserved
    a_refund_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
        refund[vc] |-> open_count_r[vc] != '0 && i_refund_rows <= open_queue_r[vc][0])
    else
      $error("VC %0d refunded %0d rows with no open frame that reserved them", vc, i_refund_rows);

    // The queue holds every open frame
    a_open_frames :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset) !queue_full[vc])
    else $error("VC %0d opened more than %0d frames", vc, OPEN_FRAMES);
  end

endmodule
