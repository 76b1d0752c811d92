// AXI4-Stream packet source for one VC

module ldg_tb_axi_source
  import ldg_tb_pkg::*;
#(
    parameter int LANES  = 4,
    parameter int END_ID = 0,
    parameter int VC     = 0
) (
    input logic i_clk,

    output logic o_tvalid,
    input logic i_tready,
    output logic [32*LANES-1:0] o_tdata,
    output logic [4*LANES-1:0] o_tkeep,
    output logic o_tlast,
    output logic o_tuser
);

  localparam int BEAT_BYTES = 4 * LANES;

  rng_c rng;
  packet_c packet;
  int beat = 0;
  int number = 0;
  int sweep_length = 0;

  initial begin
    o_tvalid = 1'b0;
    o_tdata  = '0;
    o_tkeep  = '0;
    o_tlast  = 1'b0;
    o_tuser  = 1'b0;
  end

  // Draw the next packet of this stream
  function automatic packet_c next_packet();
    int length;
    if (env.cfg.length_mode == LENGTH_SWEEP) begin
      if (sweep_length < env.cfg.length_min || sweep_length >= env.cfg.length_max)
        sweep_length = env.cfg.length_min;
      else sweep_length++;
      length = sweep_length;
    end else begin
      length = rng.range(env.cfg.length_min, env.cfg.length_max);
    end
    next_packet = new(END_ID, VC, number, length, rng.percent(env.cfg.tuser_percent));
    number++;
  endfunction

  // Drive one beat, with random bytes past the end and random enables where allowed
  function automatic void drive_beat();
    logic [32*LANES-1:0] data;
    logic [4*LANES-1:0] keep;
    int index;
    int valid_bytes;
    bit last;
    for (int i = 0; i < BEAT_BYTES; i++) begin
      index = beat * BEAT_BYTES + i;
      data[8*i+:8] = index < packet.length ? packet.data[index] : 8'(rng.next());
    end
    last = (beat + 1) * BEAT_BYTES >= packet.length;
    if (last) begin
      valid_bytes = packet.length - beat * BEAT_BYTES;
      keep = '0;
      for (int i = 0; i < valid_bytes; i++) keep[i] = 1'b1;
      if (env.cfg.random_keep && rng.percent(50)) begin
        for (int i = 0; i < valid_bytes - 1; i++) keep[i] = rng.next() & 1;
        if (valid_bytes == 1 && rng.percent(50)) keep = '0;
      end
    end else begin
      keep = '1;
      if (env.cfg.random_keep && rng.percent(25))
        for (int i = 0; i < BEAT_BYTES; i++) keep[i] = rng.next() & 1;
    end
    o_tvalid <= 1'b1;
    o_tdata  <= data;
    o_tkeep  <= keep;
    o_tlast  <= last;
    o_tuser  <= last ? packet.error_end : rng.next() & 1'b1;
  endfunction

  always @(posedge i_clk) begin
    if (env == null || !env.running) begin
      o_tvalid <= 1'b0;
    end else begin
      if (rng == null) rng = new(env.cfg.seed, 32'h100 + 32'(END_ID * 16 + VC));

      // Count an accepted beat
      if (o_tvalid && i_tready) begin
        if (beat == 0) env.sb.push(packet);
        note_progress();
        if (o_tlast) packet = null;
        else beat++;
      end

      // Hold a beat until it is taken, then pick the next one
      if (!o_tvalid || i_tready) begin
        if (packet == null && (env.cfg.packets[END_ID][VC] < 0 ||
                               number < env.cfg.packets[END_ID][VC])) begin
          packet = next_packet();
          beat   = 0;
        end
        if (packet != null && !env.cfg.pause[END_ID] && !rng.percent(env.cfg.gap_percent))
          drive_beat();
        else o_tvalid <= 1'b0;
      end
    end
  end

endmodule
