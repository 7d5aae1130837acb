module lme_mdtx
  import lme_pkg::*;
#(
    parameter int NUM_INSTRUMENTS = 512
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_core_en,
    input  logic                      i_valid,
    input  md_event_t                 i_md,
    output logic                      o_room,
    output logic                      o_tvalid,
    input  logic                      i_tready,
    output logic      [MD_DATA_W-1:0] o_tdata,
    output logic                      o_tlast,
    output logic                      o_init_done
);

  localparam int INSTR_IDX_W = NUM_INSTRUMENTS > 1 ? $clog2(NUM_INSTRUMENTS) : 1;
  localparam int WORDS = (NUM_INSTRUMENTS + 1) / 2;
  localparam int WORD_ADDR_W = WORDS > 1 ? $clog2(WORDS) : 1;
  localparam int WORD_W = 2 * MDSEQ_W;
  localparam int RECORD_W = $bits(md_wire_t);
  localparam int BUFFER_DEPTH = 256;
  localparam int FRONT_DEPTH = 4;
  localparam int FRONT_COUNT_W = $clog2(FRONT_DEPTH + 1);
  // the sram buffer holds its ring and its input and output stages
  localparam int BUFFER_IN_DEPTH = 4;
  localparam int BUFFER_OUT_DEPTH = 2;
  localparam int BUFFER_CAPACITY = BUFFER_DEPTH + BUFFER_IN_DEPTH + BUFFER_OUT_DEPTH;
  localparam int BUFFER_COUNT_W = $clog2(BUFFER_CAPACITY + 1);
  localparam int TOTAL_CAPACITY = BUFFER_CAPACITY + FRONT_DEPTH;
  localparam int ROOM_MARGIN = 2;
  localparam int BEAT_W = 2;

  logic init_done;
  logic [WORD_ADDR_W-1:0] init_address;

  logic [INSTR_IDX_W-1:0] in_index;
  logic [WORD_ADDR_W-1:0] in_word;
  logic [WORD_W-1:0] counter_rd_data;
  logic counter_wr_en;
  logic [WORD_ADDR_W-1:0] counter_wr_address;
  logic [WORD_W-1:0] counter_wr_data;

  logic stage_valid_r;
  md_event_t stage_md_r;
  logic [WORD_ADDR_W-1:0] stage_word_r;
  logic stage_half_r;
  logic stage_push;
  logic [WORD_W-1:0] current_word;
  mdseq_t next_seq;
  logic [WORD_W-1:0] updated_word;
  md_wire_t stage_record;

  logic last_write_valid_r;
  logic [WORD_ADDR_W-1:0] last_write_word_r;
  logic [WORD_W-1:0] last_write_data_r;

  logic front_ready;
  logic front_valid;
  md_wire_t front_record;
  logic [FRONT_COUNT_W-1:0] front_count;
  // the credit works from the counts
  /* verilator lint_off UNUSEDSIGNAL */
  logic front_empty;
  logic front_full;
  /* verilator lint_on UNUSEDSIGNAL */

  logic buffer_ready;
  logic head_valid;
  logic head_ready;
  md_wire_t head_record;
  logic [BUFFER_COUNT_W-1:0] buffer_count;
  /* verilator lint_off UNUSEDSIGNAL */
  logic buffer_empty;
  logic buffer_full;
  /* verilator lint_on UNUSEDSIGNAL */

  logic beat_valid_r;
  logic [BEAT_W-1:0] beat_r;
  logic [BEAT_W-1:0] last_beat_r;
  md_wire_t record_r;
  logic beat_last;

  // counter sweep, two instruments per word
  lme_sweep #(
      .LENGTH (WORDS),
      .INDEX_W(WORD_ADDR_W)
  ) u_sweep (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .o_index(init_address),
      .o_done (init_done)
  );

  // sequence counters
  assign in_index = i_md.instrument[INSTR_IDX_W-1:0];
  assign in_word  = WORD_ADDR_W'({1'b0, in_index} >> 1);

  lme_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(WORDS)
  ) u_counter (
      .i_clk    (i_clk),
      .i_rd_en  (i_rst_n && i_core_en && i_valid),
      .i_rd_addr(in_word),
      .o_rd_data(counter_rd_data),
      .i_wr_en  (counter_wr_en),
      .i_wr_addr(counter_wr_address),
      .i_wr_data(counter_wr_data)
  );

  // read-modify-write stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
      last_write_valid_r <= 1'b0;
    end else if (i_core_en) begin
      stage_valid_r <= i_valid;
      last_write_valid_r <= stage_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_core_en) begin
      stage_md_r <= i_md;
      stage_word_r <= in_word;
      stage_half_r <= in_index[0];
      last_write_word_r <= stage_word_r;
      last_write_data_r <= updated_word;
    end
  end

  // the ram returns the old word when the previous event wrote it in the read cycle
  assign current_word = (last_write_valid_r && (last_write_word_r == stage_word_r))
      ? last_write_data_r : counter_rd_data;

  always_comb begin
    updated_word = current_word;
    if (stage_half_r) begin
      next_seq = current_word[WORD_W-1:MDSEQ_W] + 1'b1;
      updated_word[WORD_W-1:MDSEQ_W] = next_seq;
    end else begin
      next_seq = current_word[MDSEQ_W-1:0] + 1'b1;
      updated_word[MDSEQ_W-1:0] = next_seq;
    end
  end

  assign stage_push = i_core_en && stage_valid_r;
  // no counter access while reset is asserted, because the sweep address is not yet reset in the
  // first cycle of reset and can lie past the end of the table
  assign counter_wr_en = i_rst_n && (!init_done || stage_push);
  assign counter_wr_address = init_done ? stage_word_r : init_address;
  assign counter_wr_data = init_done ? updated_word : '0;

  // record image
  always_comb begin
    stage_record            = '0;
    stage_record.md_type    = stage_md_r.md_type;
    stage_record.side       = 8'(stage_md_r.side);
    stage_record.instrument = stage_md_r.instrument;
    stage_record.md_seq     = next_seq;
    stage_record.seq        = stage_md_r.seq;
    stage_record.price      = stage_md_r.price;
    stage_record.word_a     = stage_md_r.qty_a;
    stage_record.word_b     = stage_md_r.qty_b;
    if (md_beats(stage_md_r.md_type) == MD_MAX_BEATS) begin
      stage_record.word_c = stage_md_r.qty_c;
      stage_record.word_d = stage_md_r.qty_d;
      stage_record.word_e = stage_md_r.qty_e;
      stage_record.word_f = stage_md_r.qty_f;
    end
  end

  // record buffer
  lme_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(FRONT_DEPTH)
  ) u_front (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(1'b0),
      .i_valid(stage_push),
      .o_ready(front_ready),
      .i_data (stage_record),
      .o_valid(front_valid),
      .i_ready(buffer_ready),
      .o_data (front_record),
      .o_count(front_count),
      .o_empty(front_empty),
      .o_full (front_full)
  );

  lme_fifo_sram #(
      .WIDTH    (RECORD_W),
      .DEPTH    (BUFFER_DEPTH),
      .IN_DEPTH (BUFFER_IN_DEPTH),
      .OUT_DEPTH(BUFFER_OUT_DEPTH)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(front_valid),
      .o_ready(buffer_ready),
      .i_data (front_record),
      .o_valid(head_valid),
      .i_ready(head_ready),
      .o_data (head_record),
      .o_count(buffer_count),
      .o_empty(buffer_empty),
      .o_full (buffer_full)
  );

  // the stage and the next cycle's event are both still to be pushed
  assign o_room = (32'(front_count) + 32'(stage_valid_r) <= FRONT_DEPTH - 2)
      && (32'(front_count) + 32'(buffer_count) + 32'(stage_valid_r) + ROOM_MARGIN
      <= TOTAL_CAPACITY);

  // beat serializer
  assign beat_last = beat_r == last_beat_r;
  assign head_ready = !beat_valid_r || (i_tready && beat_last);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
      beat_r <= '0;
    end else if (head_valid && head_ready) begin
      beat_valid_r <= 1'b1;
      beat_r <= '0;
    end else if (beat_valid_r && i_tready) begin
      beat_valid_r <= !beat_last;
      beat_r <= beat_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_valid && head_ready) begin
      record_r <= head_record;
      last_beat_r <= BEAT_W'(md_beats(md_type_e'(head_record.md_type)) - 1);
    end
  end

  assign o_tvalid = beat_valid_r;
  assign o_tlast = beat_valid_r && beat_last;
  assign o_tdata = record_r[MD_DATA_W*beat_r+:MD_DATA_W];
  assign o_init_done = init_done;

  // assertions
  a_push_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_push |-> front_ready);

  a_no_input_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done && i_core_en |-> !i_valid);

  a_instrument_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_core_en && i_valid |-> 32'(i_md.instrument) < NUM_INSTRUMENTS);

  a_stream_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tvalid && !i_tready |=> o_tvalid && $stable(
      o_tdata
  ) && $stable(
      o_tlast
  ));

  a_beats_of_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      beat_valid_r |-> (32'(last_beat_r) == 1 || 32'(last_beat_r) == 2) && beat_r <= last_beat_r);

endmodule
