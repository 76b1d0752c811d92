// APB4 host serving queued requests

module ldg_tb_apb_host
  import ldg_tb_pkg::*;
#(
    parameter int END_ID   = 0,
    parameter int MAX_WAIT = 1000
) (
    input logic i_clk,

    output logic o_psel,
    output logic o_penable,
    output logic o_pwrite,
    output logic [11:0] o_paddr,
    output logic [31:0] o_pwdata,
    output logic [3:0] o_pstrb,
    output logic [2:0] o_pprot,
    input logic i_pready,
    input logic [31:0] i_prdata,
    input logic i_pslverr
);

  apb_request_c request;
  int waits = 0;
  int transfers = 0;
  int longest_wait = 0;

  initial begin
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
  end

  // Setup phase, then access phase held through wait states until pready
  always @(posedge i_clk) begin
    if (o_psel && o_penable) begin
      if ($isunknown(i_pready))
        fail($sformatf("end %s APB pready unknown in the access phase of 0x%03x", end_name(END_ID),
                       request.address));
      if (i_pready === 1'b1) begin
        if ($isunknown(i_pslverr) || (!request.write && $isunknown(i_prdata)))
          fail($sformatf(
               "end %s APB %s of 0x%03x completed with unknown prdata or pslverr",
               end_name(
                   END_ID
               ),
               pick(
                   request.write, "write", "read"
               ),
               request.address
               ));
        request.rdata  = i_prdata;
        request.slverr = i_pslverr;
        request.done   = 1'b1;
        if (waits > longest_wait) longest_wait = waits;
        transfers++;
        o_psel <= 1'b0;
        o_penable <= 1'b0;
      end else begin
        waits++;
        if (waits > MAX_WAIT)
          fail($sformatf(
               "end %s APB %s of 0x%03x: no pready in %0d cycles",
               end_name(
                   END_ID
               ),
               pick(
                   request.write, "write", "read"
               ),
               request.address,
               MAX_WAIT
               ));
      end
    end else if (o_psel) begin
      o_penable <= 1'b1;
    end else if (env != null && env.apb_requests[END_ID].size() > 0) begin
      request = env.apb_requests[END_ID].pop_front();
      waits   = 0;
      o_psel   <= 1'b1;
      o_pwrite <= request.write;
      o_paddr  <= request.address;
      o_pwdata <= request.write ? request.wdata : 32'(transfers) * 32'h9E37_79B9;
      o_pstrb  <= request.write ? 4'hF : 4'h0;
      o_pprot  <= 3'(transfers);
    end
  end

endmodule
