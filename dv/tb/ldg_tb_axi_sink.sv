// AXI4-Stream sink and beat checker for one VC

module ldg_tb_axi_sink
  import ldg_tb_pkg::*;
#(
    parameter int LANES  = 4,
    parameter int END_ID = 0,
    parameter int VC     = 0
) (
    input logic i_clk,

    input logic i_tvalid,
    output logic o_tready,
    input logic [32*LANES-1:0] i_tdata,
    input logic [4*LANES-1:0] i_tkeep,
    input logic i_tlast,
    input logic i_tuser
);

  localparam int BEAT_BYTES = 4 * LANES;

  rng_c rng;
  logic [7:0] bytes[$];
  int beats = 0;

  // A presented beat must stay until it is taken
  bit held = 1'b0;
  logic [32*LANES-1:0] held_data;
  logic [4*LANES-1:0] held_keep;
  logic held_last;
  logic held_user;

  initial o_tready = 1'b0;

  function automatic string where();
    return $sformatf("end %s vc %0d beat %0d", end_name(END_ID), VC, beats);
  endfunction

  // Check the last beat and hand the packet to the scoreboard
  function automatic void last_beat();
    int count;
    bit error_beat;
    error_beat = 1'b0;
    if (i_tkeep == '0) begin
      if (!i_tuser) fail($sformatf("%s: last beat with tkeep zero and no tuser", where()));
      error_beat = 1'b1;
    end else if ((i_tkeep & (i_tkeep + 1'b1)) != '0) begin
      fail($sformatf("%s: last beat tkeep %h is not contiguous from byte 0", where(), i_tkeep));
    end else begin
      count = $countones(i_tkeep);
      for (int i = 0; i < count; i++) bytes.push_back(i_tdata[8*i+:8]);
    end
    env.sb.receive(END_ID, VC, bytes, i_tuser, error_beat);
    bytes.delete();
    beats = 0;
  endfunction

  always @(posedge i_clk) begin
    if (env == null || !env.running) begin
      o_tready <= 1'b0;
      held = 1'b0;
    end else begin
      if (rng == null) rng = new(env.cfg.seed, 32'h200 + 32'(END_ID * 16 + VC));

      if (held && (!i_tvalid || i_tdata != held_data || i_tkeep != held_keep ||
                   i_tlast != held_last || i_tuser != held_user))
        fail($sformatf("%s: beat changed or withdrawn before it was taken", where()));

      if (i_tvalid && o_tready) begin
        if (beats == 0) env.sb.first_beat(END_ID, VC, i_tdata[31:0]);
        note_progress();
        if (i_tlast) begin
          last_beat();
        end else begin
          if (i_tkeep != '1)
            fail($sformatf("%s: tkeep %h on a beat without tlast", where(), i_tkeep));
          for (int i = 0; i < BEAT_BYTES; i++) bytes.push_back(i_tdata[8*i+:8]);
          beats++;
        end
      end

      held = i_tvalid && !o_tready;
      held_data = i_tdata;
      held_keep = i_tkeep;
      held_last = i_tlast;
      held_user = i_tuser;
      o_tready <= rng.percent(env.cfg.ready_percent);
    end
  end

endmodule
