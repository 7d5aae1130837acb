module lme_hash
  import lme_pkg::*;
  import lme_crc64_pkg::*;
#(
    parameter  int NUM_INSTRUMENTS = 512,
    localparam int HASH_W          = STATE_HASH_W,
    localparam int EPOCH_W         = 32
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_core_en,
    input  logic                     i_upd_valid,
    input  instr_t                   i_upd_instr,
    input  logic                     i_upd_old_valid,
    input  logic                     i_upd_old_stop,
    input  ord_image_t               i_upd_old_image,
    input  logic                     i_upd_new_valid,
    input  logic                     i_upd_new_stop,
    input  ord_image_t               i_upd_new_image,
    input  logic                     i_upd_direct,
    input  logic       [ HASH_W-1:0] i_upd_delta,
    input  price_t                   i_upd_last_change,
    input  logic                     i_checkpoint,
    input  logic                     i_rd_valid,
    input  instr_t                   i_rd_instr,
    output logic                     o_rd_done,
    output logic       [ HASH_W-1:0] o_rd_value,
    output logic       [EPOCH_W-1:0] o_rd_epoch,
    output logic                     o_init_done
);

  localparam int INDEX_W = (NUM_INSTRUMENTS > 1) ? $clog2(NUM_INSTRUMENTS) : 1;
  localparam int BANKS = 2;
  localparam int BANK_W = $clog2(BANKS);
  localparam int BANK_DEPTH = (NUM_INSTRUMENTS + BANKS - 1) / BANKS;
  localparam int ROW_W = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [HASH_W-1:0] hash_t;

  // crcs of the all-zero images: 32 bytes for a plain order, 40 for an iceberg, 48 for a stop
  localparam hash_t PLAIN_ZERO_CRC = crc64_of_zero(IMAGE_W);
  localparam hash_t ICEBERG_ZERO_CRC = crc64_of_zero(ICEBERG_IMAGE_W);
  localparam hash_t STOP_ZERO_CRC = crc64_of_zero(ORD_IMAGE_W);
  localparam int PLAIN_PAD_W = ORD_IMAGE_W - IMAGE_W;
  localparam int ICEBERG_PAD_W = ORD_IMAGE_W - ICEBERG_IMAGE_W;
  // the last price sits in the top bytes of the 40-byte instrument image, which are the top
  // bytes of the 48-byte crc input too
  localparam int LAST_PRICE_LSB = ORD_IMAGE_W - PRICE_W;

  // instruments are spread over the banks by their low index bits, and the bits above are the row
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_t bank_of(index_t index);
    return bank_t'(index);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic row_t row_of(index_t index);
    return row_t'({{BANK_W{1'b0}}, index} >> BANK_W);
  endfunction

  // init sweep
  logic init_done_r;
  row_t sweep_r;
  logic sweep_write;

  // stage 1: difference of the two images
  logic s1_valid_r;
  index_t s1_index_r;
  ord_image_t s1_diff_r;
  hash_t s1_zero_r;
  logic s1_checkpoint_r;
  ord_image_t old_placed;
  ord_image_t new_placed;
  ord_image_t last_placed;
  ord_image_t diff;
  hash_t old_zero;
  hash_t new_zero;
  hash_t zero_terms;
  hash_t s1_crc;

  // stage 2: read-modify-write of the current hash
  logic s2_valid_r;
  index_t s2_index_r;
  hash_t s2_delta_r;
  logic s2_checkpoint_r;
  logic s2_write;
  logic s2_copy;
  logic s2_forward;
  hash_t s2_old;
  hash_t s2_new;

  // last written hash, for the update behind it
  logic last_valid_r;
  index_t last_index_r;
  hash_t last_value_r;

  // epochs
  logic [NUM_INSTRUMENTS-1:0] copied_r;
  logic [NUM_INSTRUMENTS-1:0] copied_nxt;
  logic [EPOCH_W-1:0] epoch_r;

  // readout
  index_t rd_index;
  logic rd1_valid_r;
  bank_t rd1_bank_r;
  logic rd1_copied_r;
  logic rd1_ready_r;
  logic [EPOCH_W-1:0] rd1_epoch_r;
  hash_t rd1_value;
  logic rd_done_r;
  hash_t rd_value_r;
  logic [EPOCH_W-1:0] rd_epoch_r;

  // ram ports, one of each a bank
  logic [BANKS-1:0] hash_rd;
  logic [BANKS-1:0] hash_wr;
  logic [BANKS-1:0] copy_rd;
  logic [BANKS-1:0] checkpoint_wr;
  row_t hash_wr_row;
  hash_t hash_wr_data;
  hash_t hash_rdata[BANKS];
  hash_t copy_rdata[BANKS];
  hash_t checkpoint_rdata[BANKS];

  // init sweep, every bank a cycle
  assign sweep_write = i_core_en && !init_done_r;

  lme_sweep #(
      .LENGTH (BANK_DEPTH),
      .INDEX_W(ROW_W)
  ) u_sweep (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (i_core_en),
      .o_index(sweep_r),
      .o_done (init_done_r)
  );

  // stage 1
  // A crc is its all-zero constant plus a part linear in the data, and leading zero bytes add
  // nothing to that part. A shorter image therefore goes in behind zero bytes up to 48, which
  // leaves its crc its own length's, and one 48-byte crc of the difference serves every image.
  // The zero terms take out the 48-byte constant and put in each valid image's own.
  // The change of the last price needs no network of its own. Its term is that of a 40-byte
  // image holding only the change in its top 8 bytes, which are also the top 8 bytes of the
  // 48-byte input, so it is xored into the difference there.
  function automatic ord_image_t placed(logic stop, ord_image_t image);
    if (stop) begin
      return image;
    end
    if (image[IMAGE_W+:QTY_W] != '0) begin
      return {image[ICEBERG_IMAGE_W-1:0], ICEBERG_PAD_W'(0)};
    end
    return {image[IMAGE_W-1:0], PLAIN_PAD_W'(0)};
  endfunction

  function automatic hash_t zero_of(logic stop, qty_t display);
    if (stop) begin
      return STOP_ZERO_CRC;
    end
    return (display == '0) ? PLAIN_ZERO_CRC : ICEBERG_ZERO_CRC;
  endfunction

  // a delta worked out ahead stands in for the images
  always_comb begin
    old_placed = '0;
    old_zero   = '0;
    new_placed = '0;
    new_zero   = '0;
    if (i_upd_old_valid && !i_upd_direct) begin
      old_placed = placed(i_upd_old_stop, i_upd_old_image);
      old_zero   = zero_of(i_upd_old_stop, i_upd_old_image[IMAGE_W+:QTY_W]);
    end
    if (i_upd_new_valid && !i_upd_direct) begin
      new_placed = placed(i_upd_new_stop, i_upd_new_image);
      new_zero   = zero_of(i_upd_new_stop, i_upd_new_image[IMAGE_W+:QTY_W]);
    end
  end

  assign last_placed = {i_upd_last_change, LAST_PRICE_LSB'(0)};
  assign diff = old_placed ^ new_placed ^ last_placed;
  assign zero_terms = STOP_ZERO_CRC ^ old_zero ^ new_zero ^ (i_upd_direct ? i_upd_delta : '0);

  // updates and checkpoints enter only with the enable, and the stages behind drain in every
  // cycle, so a checkpoint shows two cycles after its take even while the core is stopped, as
  // it is in replay once the input holds
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s1_checkpoint_r <= 1'b0;
    end else begin
      s1_valid_r <= i_core_en && i_upd_valid;
      s1_checkpoint_r <= i_core_en && i_checkpoint;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_core_en && i_upd_valid) begin
      s1_index_r <= index_t'(i_upd_instr);
      s1_diff_r  <= diff;
      s1_zero_r  <= zero_terms;
    end
  end

  lme_crc64 #(
      .WIDTH(ORD_IMAGE_W)
  ) u_crc (
      .i_data(s1_diff_r),
      .o_crc (s1_crc)
  );

  // stage 2
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s2_checkpoint_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
      s2_checkpoint_r <= s1_checkpoint_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      s2_index_r <= s1_index_r;
      s2_delta_r <= s1_crc ^ s1_zero_r;
    end
  end

  // the ram read of this update was issued beside the write of the update ahead, and a read
  // of the address being written returns the old data, so that one write is forwarded
  assign s2_forward = last_valid_r && (last_index_r == s2_index_r);
  assign s2_old = s2_forward ? last_value_r : hash_rdata[bank_of(s2_index_r)];
  assign s2_new = s2_old ^ s2_delta_r;
  assign s2_write = s2_valid_r;
  assign s2_copy = !copied_r[s2_index_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_valid_r <= 1'b0;
    end else if (s2_write) begin
      last_valid_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_write) begin
      last_index_r <= s2_index_r;
      last_value_r <= s2_new;
    end
  end

  // epochs
  // a checkpoint travels with the updates presented beside it, so it counts them in the old epoch
  always_comb begin
    copied_nxt = copied_r;
    if (s2_valid_r) begin
      copied_nxt[s2_index_r] = 1'b1;
    end
    if (s2_checkpoint_r) begin
      copied_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      copied_r <= '0;
      epoch_r  <= '0;
    end else begin
      copied_r <= copied_nxt;
      if (s2_checkpoint_r) begin
        epoch_r <= epoch_r + 1'b1;
      end
    end
  end

  // readout
  // the readout has read ports of its own and changes no core state, so it runs whatever the
  // enable, and answers while the core is stopped
  assign rd_index = (32'(i_rd_instr) < NUM_INSTRUMENTS) ? index_t'(i_rd_instr) : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd1_valid_r <= 1'b0;
      rd_done_r   <= 1'b0;
    end else begin
      rd1_valid_r <= i_rd_valid;
      rd_done_r   <= rd1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      rd1_bank_r   <= bank_of(rd_index);
      rd1_copied_r <= copied_r[rd_index];
      rd1_ready_r  <= init_done_r;
      rd1_epoch_r  <= epoch_r;
    end
  end

  always_comb begin
    rd1_value = copy_rdata[rd1_bank_r];
    if (rd1_copied_r) begin
      rd1_value = checkpoint_rdata[rd1_bank_r];
    end
    if (!rd1_ready_r) begin
      rd1_value = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd1_valid_r) begin
      rd_value_r <= rd1_value;
      rd_epoch_r <= rd1_epoch_r;
    end
  end

  assign o_rd_done = rd_done_r;
  assign o_rd_value = rd_value_r;
  assign o_rd_epoch = rd_epoch_r;
  assign o_init_done = init_done_r;

  // rams, banked by the low instrument bits so that the sweep clears a row of every bank a cycle
  assign hash_wr_row = sweep_write ? sweep_r : row_of(s2_index_r);
  assign hash_wr_data = sweep_write ? '0 : s2_new;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign hash_rd[bank] = s1_valid_r && (bank_of(s1_index_r) == bank_t'(bank));
    assign hash_wr[bank] = sweep_write || (s2_write && (bank_of(s2_index_r) == bank_t'(bank)));
    assign copy_rd[bank] = i_rd_valid && (bank_of(rd_index) == bank_t'(bank));
    assign checkpoint_wr[bank] = s2_write && s2_copy && (bank_of(s2_index_r) == bank_t'(bank));

    // current hash, read by the updates
    lme_ram_1r1w #(
        .WIDTH(HASH_W),
        .DEPTH(BANK_DEPTH)
    ) u_hash (
        .i_clk    (i_clk),
        .i_rd_en  (hash_rd[bank]),
        .i_rd_addr(row_of(s1_index_r)),
        .o_rd_data(hash_rdata[bank]),
        .i_wr_en  (hash_wr[bank]),
        .i_wr_addr(hash_wr_row),
        .i_wr_data(hash_wr_data)
    );

    // copy of the current hash, read by the readout
    lme_ram_1r1w #(
        .WIDTH(HASH_W),
        .DEPTH(BANK_DEPTH)
    ) u_hash_copy (
        .i_clk    (i_clk),
        .i_rd_en  (copy_rd[bank]),
        .i_rd_addr(row_of(rd_index)),
        .o_rd_data(copy_rdata[bank]),
        .i_wr_en  (hash_wr[bank]),
        .i_wr_addr(hash_wr_row),
        .i_wr_data(hash_wr_data)
    );

    // value at the checkpoint, written by the first update of the epoch
    lme_ram_1r1w #(
        .WIDTH(HASH_W),
        .DEPTH(BANK_DEPTH)
    ) u_checkpoint (
        .i_clk    (i_clk),
        .i_rd_en  (copy_rd[bank]),
        .i_rd_addr(row_of(rd_index)),
        .o_rd_data(checkpoint_rdata[bank]),
        .i_wr_en  (checkpoint_wr[bank]),
        .i_wr_addr(row_of(s2_index_r)),
        .i_wr_data(s2_old)
    );
  end

  // assertions
  if (BANKS < 2 || (BANKS & (BANKS - 1)) != 0) begin : g_bad_banks
    $error("lme_hash: BANKS must be a power of two and at least 2");
  end

  a_update_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_core_en && i_upd_valid |-> 32'(i_upd_instr) < NUM_INSTRUMENTS);

  a_no_update_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_core_en && !init_done_r |-> !i_upd_valid && !i_checkpoint);

  a_no_sweep_with_update :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(sweep_write && s2_write));

  a_read_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |=> ##1 o_rd_done);

  a_epoch_clears_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s2_checkpoint_r |=> copied_r == '0);

  a_stopped_takes_nothing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_core_en |=> !s1_valid_r && !s1_checkpoint_r);

  a_stopped_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_core_en |=> $stable(sweep_r));

endmodule
