// Transmit row packing and control-word insertion

module ldg_link_tx_out
  import ldg_pkg::*;
#(
    parameter int LANES = 4,
    parameter int FIFO_DEPTH = 8
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_link_reset,
    input logic i_link_up,
    input logic i_lset_up,
    input logic i_flush,

    // Frame rows from the return stage
    input  logic                                   i_row_valid,
    input  logic                                   i_row_first,
    input  logic                                   i_row_end,
    input  word_t                                  i_row_sof,
    input  word_t     [                 LANES-1:0] i_row_data,
    input  logic      [     $clog2(LANES + 1)-1:0] i_row_words,
    input  end_kind_e                              i_row_end_kind,
    input  logic      [                       1:0] i_row_last_bytes_m1,
    output logic      [$clog2(FIFO_DEPTH + 3)-1:0] o_level,

    // Control requests
    input  logic                       i_ack_request,
    input  seq_t                       i_ack_seq,
    output logic                       o_ack_taken,
    input  logic                       i_nack_request,
    input  seq_t                       i_nack_seq,
    input  recovery_t                  i_nack_recovery,
    output logic                       o_nack_taken,
    input  logic                       i_fct_request,
    input  vc_t                        i_fct_vc,
    input  credit_t                    i_fct_limit,
    output logic                       o_fct_taken,
    input  logic                       i_lset_valid,
    input  word_t     [LSET_WORDS-1:0] i_lset_words,
    output logic                       o_lset_ready,

    // Word groups to the multi-lane layer
    output logic                          o_grp_valid,
    input  logic                          i_grp_ready,
    output logic  [$clog2(LANES + 3)-1:0] o_grp_count,
    output word_t [            LANES+1:0] o_grp_words,
    output logic  [            LANES+1:0] o_grp_control,
    output logic  [                  1:0] o_grp_mode
);

  localparam int GROUP_WORDS = LANES + 2;
  localparam int COUNT_BITS = $clog2(GROUP_WORDS + 1);
  localparam int WORD_COUNT_BITS = $clog2(LANES + 1);
  localparam int POINTER_BITS = $clog2(FIFO_DEPTH);
  localparam int LEVEL_BITS = $clog2(FIFO_DEPTH + 3);
  localparam logic [1:0] MODE_STRIPED = 2'd0;
  localparam logic [1:0] MODE_NACK = 2'd1;
  localparam logic [1:0] MODE_LSET = 2'd2;

  typedef enum logic [2:0] {
    LSET_IDLE,
    LSET_ROLES,
    LSET_DIRECTIONS,
    LSET_INTERVAL,
    LSET_HANDOVER
  } lset_state_e;

  typedef enum logic [2:0] {
    SELECT_NONE,
    SELECT_LSET,
    SELECT_NACK,
    SELECT_ACK,
    SELECT_FCT,
    SELECT_ROW
  } select_e;

  // CRC word stage
  logic s4_valid_r;
  logic s4_first_r;
  logic s4_end_r;
  word_t s4_sof_r;
  word_t [LANES-1:0] s4_data_r;
  logic [WORD_COUNT_BITS-1:0] s4_words_r;
  end_kind_e s4_end_kind_r;
  logic [1:0] s4_last_bytes_m1_r;
  logic [15:0] s4_end_head;

  // Packing stage
  logic s5_valid_r;
  logic s5_first_r;
  logic s5_end_r;
  word_t s5_sof_r;
  word_t [LANES-1:0] s5_data_r;
  logic [WORD_COUNT_BITS-1:0] s5_words_r;
  logic [15:0] s5_end_head_r;
  logic [15:0] crc_end;
  word_t end_word;
  logic [COUNT_BITS-1:0] pack_count;
  word_t [GROUP_WORDS-1:0] pack_words;
  logic [GROUP_WORDS-1:0] pack_control;

  // Row FIFO
  logic [COUNT_BITS-1:0] fifo_count[FIFO_DEPTH];
  word_t [GROUP_WORDS-1:0] fifo_words[FIFO_DEPTH];
  logic [GROUP_WORDS-1:0] fifo_control[FIFO_DEPTH];
  logic [POINTER_BITS-1:0] write_pointer_r;
  logic [POINTER_BITS-1:0] read_pointer_r;
  logic [POINTER_BITS:0] fill_r;
  logic fifo_push;
  logic fifo_pop;

  // Output register
  logic out_valid_r;
  logic [COUNT_BITS-1:0] out_count_r;
  word_t [GROUP_WORDS-1:0] out_words_r;
  logic [GROUP_WORDS-1:0] out_control_r;
  logic [1:0] out_mode_r;
  logic out_lset_last_r;
  logic out_taken;
  logic load;
  logic lset_open;
  logic down_nack_sent_r;
  select_e select;
  logic row_ready;
  logic row_room;
  logic carry_ack;
  logic carry_fct;
  word_t carried;
  lset_state_e lset_state_r;
  logic lset_done;

  // Register the row
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= i_row_valid && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_row_valid) begin
      s4_first_r <= i_row_first;
      s4_end_r <= i_row_end;
      s4_sof_r <= i_row_sof;
      s4_data_r <= i_row_data;
      s4_words_r <= i_row_words;
      s4_end_kind_r <= i_row_end_kind;
      s4_last_bytes_m1_r <= i_row_last_bytes_m1;
    end
  end

  // Start the row CRC with the word shares
  assign s4_end_head = {s4_end_kind_r, 4'b0000, s4_last_bytes_m1_r, CODE_END};

  ldg_crc16_row #(
      .LANES(LANES)
  ) u_crc (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(s4_valid_r),
      .i_sof_valid(s4_first_r),
      .i_sof(s4_sof_r),
      .i_data(s4_data_r),
      .i_count(s4_words_r),
      .i_end(s4_end_head),
      .o_crc_end(crc_end)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      s5_valid_r <= 1'b0;
    end else begin
      s5_valid_r <= s4_valid_r && !i_flush;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s4_valid_r) begin
      s5_first_r <= s4_first_r;
      s5_end_r <= s4_end_r;
      s5_sof_r <= s4_sof_r;
      s5_data_r <= s4_data_r;
      s5_words_r <= s4_words_r;
      s5_end_head_r <= s4_end_head;
    end
  end

  // Finish the END word
  assign end_word = {crc_end[7:0], crc_end[15:8], s5_end_head_r};

  // Pack SOF, payload and END into one group
  always_comb begin
    logic [COUNT_BITS-1:0] end_position;
    end_position = COUNT_BITS'(s5_first_r) + COUNT_BITS'(s5_words_r);
    pack_words   = '0;
    pack_control = '0;
    for (int slot = 0; slot < GROUP_WORDS; slot++) begin
      if (s5_first_r) begin
        if (slot == 0) begin
          pack_words[slot]   = s5_sof_r;
          pack_control[slot] = 1'b1;
        end else if ((slot <= LANES) && (COUNT_BITS'(slot) <= COUNT_BITS'(s5_words_r))) begin
          pack_words[slot] = s5_data_r[slot-1];
        end
      end else if ((slot < LANES) && (COUNT_BITS'(slot) < COUNT_BITS'(s5_words_r))) begin
        pack_words[slot] = s5_data_r[slot];
      end
      if (s5_end_r && (COUNT_BITS'(slot) == end_position)) begin
        pack_words[slot]   = end_word;
        pack_control[slot] = 1'b1;
      end
    end
    pack_count = end_position + COUNT_BITS'(s5_end_r);
  end

  // Queue packed rows
  assign fifo_push = s5_valid_r && !i_flush;

  always_ff @(posedge i_clk) begin
    if (fifo_push) begin
      fifo_count[write_pointer_r]   <= pack_count;
      fifo_words[write_pointer_r]   <= pack_words;
      fifo_control[write_pointer_r] <= pack_control;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset || i_flush) begin
      write_pointer_r <= '0;
      read_pointer_r <= '0;
      fill_r <= '0;
    end else begin
      if (fifo_push) begin
        write_pointer_r <= write_pointer_r + POINTER_BITS'(1);
      end
      if (fifo_pop) begin
        read_pointer_r <= read_pointer_r + POINTER_BITS'(1);
      end
      fill_r <= fill_r + (POINTER_BITS + 1)'(fifo_push) - (POINTER_BITS + 1)'(fifo_pop);
    end
  end

  assign o_level = LEVEL_BITS'(fill_r) + LEVEL_BITS'(s4_valid_r) + LEVEL_BITS'(s5_valid_r);

  // Choose the next group, control words first
  // While the link is down only LSET words and one NACK go out, so that the
  // lane set can still replace a dead lane and the far end learns where to
  // replay from before it switches.
  assign out_taken = out_valid_r && i_grp_ready;
  assign load = !out_valid_r || i_grp_ready;
  assign lset_open = i_link_up || i_lset_up;

  // A row with a free slot carries a waiting ACK or FCT after its words
  // Sent alone, each of them would take a group, and so most of a lane row.
  assign row_ready = (fill_r != '0) && !i_flush;
  assign row_room = fifo_count[read_pointer_r] < COUNT_BITS'(GROUP_WORDS);
  assign carry_ack = row_room && i_ack_request;
  assign carry_fct = row_room && !i_ack_request && i_fct_request;
  assign carried = carry_ack ? make_ack(i_ack_seq) : make_fct(i_fct_vc, i_fct_limit);

  always_comb begin
    select = SELECT_NONE;
    if (lset_state_r == LSET_ROLES || lset_state_r == LSET_DIRECTIONS ||
        lset_state_r == LSET_INTERVAL) begin
      if (lset_open) begin
        select = SELECT_LSET;
      end
    end else if (!i_link_up) begin
      if (i_lset_valid && lset_state_r == LSET_IDLE && lset_open) begin
        select = SELECT_LSET;
      end else if (i_nack_request && lset_open && !down_nack_sent_r) begin
        select = SELECT_NACK;
      end
    end else if (i_nack_request) begin
      select = SELECT_NACK;
    end else if (row_ready && (carry_ack || carry_fct)) begin
      select = SELECT_ROW;
    end else if (i_ack_request) begin
      select = SELECT_ACK;
    end else if (i_fct_request) begin
      select = SELECT_FCT;
    end else if (i_lset_valid && lset_state_r == LSET_IDLE) begin
      select = SELECT_LSET;
    end else if (row_ready) begin
      select = SELECT_ROW;
    end
  end

  assign fifo_pop = load && (select == SELECT_ROW);
  assign o_nack_taken = load && (select == SELECT_NACK);
  assign o_ack_taken = load && ((select == SELECT_ACK) || (select == SELECT_ROW && carry_ack));
  assign o_fct_taken = load && ((select == SELECT_FCT) || (select == SELECT_ROW && carry_fct));
  assign lset_done = out_taken && out_lset_last_r;
  assign o_lset_ready = lset_done;

  // Send one NACK per link-down period
  // Every frame that the dead lane damages starts a new recovery, and each
  // NACK with a new number would restart the far end's replay. They all name
  // the same frame, so the first is enough until the link is up again.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      down_nack_sent_r <= 1'b0;
    end else if (i_link_up) begin
      down_nack_sent_r <= 1'b0;
    end else if (o_nack_taken) begin
      down_nack_sent_r <= 1'b1;
    end
  end

  // Step through the four LSET words
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      lset_state_r <= LSET_IDLE;
    end else if (load && select == SELECT_LSET) begin
      unique case (lset_state_r)
        LSET_IDLE: lset_state_r <= LSET_ROLES;
        LSET_ROLES: lset_state_r <= LSET_DIRECTIONS;
        LSET_DIRECTIONS: lset_state_r <= LSET_INTERVAL;
        default: lset_state_r <= LSET_HANDOVER;
      endcase
    end else if (lset_done) begin
      lset_state_r <= LSET_IDLE;
    end
  end

  // Load the output register
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_link_reset) begin
      out_valid_r <= 1'b0;
      out_lset_last_r <= 1'b0;
    end else if (load) begin
      out_valid_r <= select != SELECT_NONE;
      out_lset_last_r <= (select == SELECT_LSET) && (lset_state_r == LSET_INTERVAL);
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      out_count_r <= COUNT_BITS'(1);
      out_words_r <= '0;
      out_control_r <= GROUP_WORDS'(1);
      out_mode_r <= MODE_STRIPED;
      unique case (select)
        SELECT_LSET: begin
          out_mode_r <= MODE_LSET;
          unique case (lset_state_r)
            LSET_IDLE: out_words_r[0] <= i_lset_words[0];
            LSET_ROLES: out_words_r[0] <= i_lset_words[1];
            LSET_DIRECTIONS: out_words_r[0] <= i_lset_words[2];
            default: out_words_r[0] <= i_lset_words[3];
          endcase
        end
        // Send the NACK of a link that is down on the hot spares too
        // At one active lane the map in force may have no lane up.
        SELECT_NACK: begin
          out_mode_r <= i_link_up ? MODE_NACK : MODE_LSET;
          out_words_r[0] <= make_nack(i_nack_seq, i_nack_recovery);
        end
        SELECT_ACK: out_words_r[0] <= make_ack(i_ack_seq);
        SELECT_FCT: out_words_r[0] <= make_fct(i_fct_vc, i_fct_limit);
        SELECT_ROW: begin
          out_count_r   <= fifo_count[read_pointer_r];
          out_words_r   <= fifo_words[read_pointer_r];
          out_control_r <= fifo_control[read_pointer_r];
          if (carry_ack || carry_fct) begin
            out_count_r <= fifo_count[read_pointer_r] + COUNT_BITS'(1);
            for (int slot = 0; slot < GROUP_WORDS; slot++) begin
              if (COUNT_BITS'(slot) == fifo_count[read_pointer_r]) begin
                out_words_r[slot]   <= carried;
                out_control_r[slot] <= 1'b1;
              end
            end
          end
        end
        default: out_count_r <= '0;
      endcase
    end
  end

  assign o_grp_valid = out_valid_r;
  assign o_grp_count = out_count_r;
  assign o_grp_words = out_words_r;
  assign o_grp_control = out_control_r;
  assign o_grp_mode = out_mode_r;

`ifndef SYNTHESIS
  // Never push into a full FIFO
  a_fifo_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      fifo_push |-> (fill_r < (POINTER_BITS + 1)'(FIFO_DEPTH)) || fifo_pop)
  else $error("transmit row FIFO overflow");

  // A group is held until it is taken
  a_group_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      o_grp_valid && !i_grp_ready |=> o_grp_valid && $stable(
      o_grp_words
  ) && $stable(
      o_grp_count
  ))
  else $error("group changed before it was taken");

  // The LSET source holds its words until they are all handed over
  a_lset_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_link_reset)
      lset_state_r != LSET_IDLE |-> i_lset_valid)
  else $error("LSET request dropped before its last word was sent");
`endif

endmodule
