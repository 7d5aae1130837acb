module lme_freelist
  import lme_pkg::*;
#(
    parameter  int NUM_ORDERS = 65536,
    // bits per bitmap word; other values than 64 only serve small proofs
    parameter  int WORD_W     = 64,
    localparam int ORDER_W    = $clog2(NUM_ORDERS)
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_replay,
    input  logic                     i_valid,
    output logic                     o_ready,
    input  alloc_msg_t               i_msg,
    output logic                     o_valid,
    input  logic                     i_ready,
    output alloc_msg_t               o_msg,
    input  logic                     i_free_valid,
    input  logic       [ORDER_W-1:0] i_free_index,
    output logic                     o_init_done
);

  localparam int BIT_W = $clog2(WORD_W);
  localparam int NUM_WORDS = NUM_ORDERS / WORD_W;
  localparam int WORD_IDX_W = ORDER_W - BIT_W;
  localparam int GROUP_W = (NUM_WORDS < WORD_W) ? NUM_WORDS : WORD_W;
  localparam int NUM_GROUPS = NUM_WORDS / GROUP_W;
  localparam int GROUP_IDX_W = (NUM_GROUPS > 1) ? $clog2(NUM_GROUPS) : 1;
  localparam int GROUP_BIT_W = $clog2(GROUP_W);
  localparam int BANK_MAX_WORDS = 2048;
  localparam int BANK_WORDS = (NUM_WORDS < BANK_MAX_WORDS) ? NUM_WORDS : BANK_MAX_WORDS;
  localparam int NUM_BANKS = NUM_WORDS / BANK_WORDS;
  localparam int BANK_ADDR_W = $clog2(BANK_WORDS);
  localparam int BANK_SEL_W = (NUM_BANKS > 1) ? $clog2(NUM_BANKS) : 1;

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [WORD_IDX_W-1:0] word_idx_t;
  typedef logic [BIT_W-1:0] bit_idx_t;

  function automatic bit_idx_t lowest_set(word_t bits);
    lowest_set = '0;
    for (int i = WORD_W - 1; i >= 0; i--) begin
      if (bits[i]) begin
        lowest_set = bit_idx_t'(i);
      end
    end
  endfunction

  // init sweep
  logic init_done_r;
  logic [WORD_IDX_W-1:0] sweep_word_r;

  // level-one summary, one bit per leaf word with a free index
  logic [NUM_WORDS-1:0] summary_r;
  logic [NUM_WORDS-1:0] summary_nxt;

  // cached leaf word
  logic cur_valid_r;
  word_idx_t cur_word_r;
  word_t cur_bits_r;
  logic load_r;
  word_t load_extra_r;
  word_t cur_bits;
  word_t cur_bits_nxt;

  // free write stage
  logic fw_valid_r;
  word_idx_t fw_word_r;
  word_t fw_bits_r;
  logic fw_use_rdata_r;
  word_t fw_wdata;

  // leaf RAM ports
  logic ram_rd_en;
  word_idx_t ram_rd_addr;
  word_t ram_rd_data;
  logic ram_wr_en;
  word_idx_t ram_wr_addr;
  word_t ram_wr_data;

  // output pipeline
  logic s1_valid_r;
  alloc_msg_t s1_msg_r;
  logic s2_valid_r;
  alloc_msg_t s2_msg_r;
  logic s1_en;
  logic s2_en;

  // lowest word with a free index
  logic [NUM_GROUPS-1:0] group_any;
  logic [GROUP_IDX_W-1:0] low_group;
  logic [GROUP_W-1:0] low_group_bits;
  logic [GROUP_BIT_W-1:0] low_group_bit;
  logic any_free;
  word_idx_t low_word;

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group_any
    assign group_any[g] = |summary_r[g*GROUP_W+:GROUP_W];
  end

  assign any_free = |group_any;
  assign low_group = GROUP_IDX_W'(lowest_set(WORD_W'(group_any)));
  assign low_group_bits = summary_r[32'(low_group)*GROUP_W+:GROUP_W];
  assign low_group_bit = GROUP_BIT_W'(lowest_set(WORD_W'(low_group_bits)));

  if (NUM_GROUPS > 1) begin : g_two_level
    assign low_word = WORD_IDX_W'({low_group, low_group_bit});
  end else begin : g_one_level
    assign low_word = WORD_IDX_W'(low_group_bit);
  end

  // request decode
  logic live_new;
  logic claim;
  logic needs_word;
  word_idx_t claim_word;
  bit_idx_t claim_bit;
  word_idx_t target_word;
  logic target_valid;
  logic hit;

  assign live_new = !i_replay && i_msg.sm.msg.kind == KIND_GATEWAY
      && i_msg.sm.msg.msg_type == MSG_NEW && i_msg.sm.msg.reason == RSN_NONE;
  assign claim = i_replay && i_msg.handle_valid;
  assign needs_word = i_valid && (claim || (live_new && any_free));
  assign claim_word = i_msg.handle[BIT_W+:WORD_IDX_W];
  assign claim_bit = i_msg.handle[BIT_W-1:0];
  assign target_word = (i_valid && claim) ? claim_word : low_word;
  assign target_valid = (i_valid && claim) || any_free;
  assign hit = cur_valid_r && cur_word_r == target_word;

  assign cur_bits = load_r ? (ram_rd_data | load_extra_r) : cur_bits_r;

  // index taken from the cached word
  bit_idx_t low_bit;
  bit_idx_t take_bit;
  logic serve_ok;
  logic take_msg;
  logic take_index;
  word_t take_mask;
  logic [ORDER_W-1:0] take_order;

  assign low_bit = lowest_set(cur_bits);

  assign take_bit = claim ? claim_bit : low_bit;
  assign take_mask = word_t'(1) << take_bit;
  assign take_order = {cur_word_r, take_bit};

  always_comb begin
    serve_ok = 1'b1;
    if (i_replay) begin
      if (claim) begin
        serve_ok = hit && cur_bits[claim_bit];
      end
    end else if (live_new && any_free) begin
      serve_ok = hit;
    end
  end

  assign o_ready = init_done_r && s1_en && serve_ok;
  assign take_msg = i_valid && o_ready;
  assign take_index = take_msg && needs_word;

  // frees
  logic free_go;
  word_idx_t free_word;
  word_t free_mask;
  logic free_to_cur;
  logic free_to_fw;
  logic free_to_target;
  logic free_read_other;
  logic free_new_fw;
  logic free_read;

  assign free_go = i_free_valid && init_done_r;
  assign free_word = i_free_index[BIT_W+:WORD_IDX_W];
  assign free_mask = word_t'(1) << i_free_index[BIT_W-1:0];
  assign free_to_cur = free_go && cur_valid_r && free_word == cur_word_r;
  assign free_to_fw = free_go && fw_valid_r && free_word == fw_word_r;
  assign free_to_target = free_go && free_word == target_word;
  assign free_read_other = free_go && !free_to_cur && !free_to_fw && summary_r[free_word]
      && !free_to_target;

  // cache refill
  // the refill waits for the read port while a free reads another word, and for the
  // write port while a dirty cached word would collide with the free write stage
  logic  refill_want;
  logic  refill_go;
  logic  write_back;
  logic  fw_hit_target;
  word_t target_free_bits;
  logic  fw_write;

  assign refill_want = init_done_r && target_valid && !hit;

  assign fw_hit_target = fw_valid_r && fw_word_r == target_word;
  assign write_back = cur_valid_r && (cur_bits | (free_to_cur ? free_mask : '0)) != '0;
  assign refill_go = refill_want && !free_read_other
      && !(write_back && fw_valid_r && !fw_hit_target);
  // a refill of the word in the free write stage takes its data and drops its write
  assign fw_write = fw_valid_r && !(refill_go && fw_hit_target);
  assign target_free_bits = free_to_target ? free_mask : '0;

  assign free_new_fw = free_go && !free_to_cur && !free_to_fw && !(refill_go && free_to_target);
  assign free_read = free_new_fw && summary_r[free_word];

  assign fw_wdata = (fw_use_rdata_r ? ram_rd_data : '0) | fw_bits_r | (free_to_fw ? free_mask : '0);

  always_comb begin
    cur_bits_nxt = cur_bits;
    if (take_index) begin
      cur_bits_nxt = cur_bits_nxt & ~take_mask;
    end
    if (free_to_cur) begin
      cur_bits_nxt = cur_bits_nxt | free_mask;
    end
  end

  always_comb begin
    summary_nxt = summary_r;
    if (free_go) begin
      summary_nxt[free_word] = 1'b1;
    end
    if (take_index && cur_bits_nxt == '0) begin
      summary_nxt[cur_word_r] = 1'b0;
    end
  end

  // leaf RAM access
  always_comb begin
    ram_rd_en   = 1'b0;
    ram_rd_addr = target_word;
    if (free_read) begin
      ram_rd_en   = 1'b1;
      ram_rd_addr = free_word;
    end else if (refill_go && summary_r[target_word] && !fw_hit_target) begin
      ram_rd_en = 1'b1;
    end
  end

  always_comb begin
    ram_wr_en   = 1'b0;
    ram_wr_addr = fw_word_r;
    ram_wr_data = fw_wdata;
    if (!init_done_r) begin
      ram_wr_en   = 1'b1;
      ram_wr_addr = sweep_word_r;
      ram_wr_data = '1;
    end else if (fw_write) begin
      ram_wr_en = 1'b1;
    end else if (refill_go && write_back) begin
      ram_wr_en   = 1'b1;
      ram_wr_addr = cur_word_r;
      ram_wr_data = cur_bits_nxt;
    end
  end

  // banks of at most BANK_MAX_WORDS words, selected by the high word bits
  logic [BANK_SEL_W-1:0] rd_bank;
  logic [BANK_SEL_W-1:0] wr_bank;
  word_t bank_rd_data[NUM_BANKS];

  if (NUM_BANKS > 1) begin : g_bank_sel
    assign rd_bank = ram_rd_addr[WORD_IDX_W-1-:BANK_SEL_W];
    assign wr_bank = ram_wr_addr[WORD_IDX_W-1-:BANK_SEL_W];
  end else begin : g_one_bank
    assign rd_bank = '0;
    assign wr_bank = '0;
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    lme_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(BANK_WORDS)
    ) u_leaf_ram (
        .i_clk    (i_clk),
        .i_rd_en  (ram_rd_en && rd_bank == BANK_SEL_W'(b)),
        .i_rd_addr(ram_rd_addr[BANK_ADDR_W-1:0]),
        .o_rd_data(bank_rd_data[b]),
        .i_wr_en  (ram_wr_en && wr_bank == BANK_SEL_W'(b)),
        .i_wr_addr(ram_wr_addr[BANK_ADDR_W-1:0]),
        .i_wr_data(ram_wr_data)
    );
  end

  if (NUM_BANKS > 1) begin : g_bank_mux
    logic [BANK_SEL_W-1:0] rd_bank_r;

    always_ff @(posedge i_clk) begin
      if (ram_rd_en) begin
        rd_bank_r <= rd_bank;
      end
    end

    assign ram_rd_data = bank_rd_data[rd_bank_r];
  end else begin : g_bank_one
    assign ram_rd_data = bank_rd_data[0];
  end

  // init sweep
  lme_sweep #(
      .LENGTH (NUM_WORDS),
      .INDEX_W(WORD_IDX_W)
  ) u_sweep (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (1'b1),
      .o_index(sweep_word_r),
      .o_done (init_done_r)
  );

  // bitmap state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      // word 0 starts in the cache, so the first cycle after init can allocate
      summary_r      <= '1;
      cur_valid_r    <= 1'b1;
      cur_word_r     <= '0;
      cur_bits_r     <= '1;
      load_r         <= 1'b0;
      load_extra_r   <= '0;
      fw_valid_r     <= 1'b0;
      fw_word_r      <= '0;
      fw_bits_r      <= '0;
      fw_use_rdata_r <= 1'b0;
    end else begin
      summary_r  <= summary_nxt;
      fw_valid_r <= free_new_fw;
      if (free_new_fw) begin
        fw_word_r      <= free_word;
        fw_bits_r      <= free_mask;
        fw_use_rdata_r <= free_read;
      end
      if (refill_go) begin
        cur_valid_r <= 1'b1;
        cur_word_r  <= target_word;
        if (fw_hit_target) begin
          load_r     <= 1'b0;
          cur_bits_r <= fw_wdata | target_free_bits;
        end else if (summary_r[target_word]) begin
          load_r       <= 1'b1;
          load_extra_r <= target_free_bits;
        end else begin
          load_r     <= 1'b0;
          cur_bits_r <= target_free_bits;
        end
      end else begin
        load_r     <= 1'b0;
        cur_bits_r <= cur_bits_nxt;
      end
    end
  end

  // output pipeline
  alloc_msg_t msg_nxt;

  always_comb begin
    msg_nxt = i_msg;
    if (!i_replay && live_new) begin
      msg_nxt.handle_valid = any_free;
      msg_nxt.handle = any_free ?
          make_handle(ORDER_W, handle_t'(take_order), i_msg.sm.seq[HANDLE_W-1:0]) : '0;
    end
  end

  assign s2_en = !s2_valid_r || i_ready;
  assign s1_en = !s1_valid_r || s2_en;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      if (s1_en) begin
        s1_valid_r <= take_msg;
      end
      if (s2_en) begin
        s2_valid_r <= s1_valid_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_msg) begin
      s1_msg_r <= msg_nxt;
    end
    if (s2_en && s1_valid_r) begin
      s2_msg_r <= s1_msg_r;
    end
  end

  assign o_valid = s2_valid_r;
  assign o_msg = s2_msg_r;
  assign o_init_done = init_done_r;

  // assertions
  if (NUM_WORDS < 2 || NUM_WORDS > WORD_W * WORD_W) begin : g_size_check
    $error("lme_freelist: NUM_ORDERS must lie between 2 and WORD_W*WORD_W words");
  end

  a_no_free_during_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done_r |-> !i_free_valid);

  a_summary_matches_cache :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cur_valid_r |-> summary_r[cur_word_r] == (cur_bits != '0));

  a_taken_bit_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_index |-> cur_bits[take_bit]);

  a_one_read_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(load_r && fw_use_rdata_r && fw_valid_r));

  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_msg
  ));

  // clearing replay mode withdraws a replayed record the allocator is still refusing
  a_in_hold :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && !o_ready |=> $changed(
      i_replay
  ) || (i_valid && $stable(
      i_msg
  )));

`ifndef SYNTHESIS
  // reference bitmaps, simulation only: indexes free inside the allocator, and handles out at the output
  logic ref_free_r[NUM_ORDERS];
  logic ref_out_r[NUM_ORDERS];
  logic deliver_handle;
  logic [ORDER_W-1:0] deliver_index;

  assign deliver_handle = o_valid && i_ready && o_msg.handle_valid;
  assign deliver_index  = o_msg.handle[ORDER_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_ORDERS; i++) begin
        ref_free_r[i] <= 1'b1;
        ref_out_r[i]  <= 1'b0;
      end
    end else begin
      if (take_index) begin
        ref_free_r[take_order] <= 1'b0;
      end
      if (free_go) begin
        ref_free_r[i_free_index] <= 1'b1;
      end
      if (i_free_valid) begin
        ref_out_r[i_free_index] <= 1'b0;
      end
      if (deliver_handle) begin
        ref_out_r[deliver_index] <= 1'b1;
      end
    end
  end

  a_alloc_free_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_index |-> ref_free_r[take_order]);

  a_free_allocated_index :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_go |-> !ref_free_r[i_free_index]);

  // the property of the uniqueness proof: no handle is delivered while it is out
  a_handle_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) deliver_handle |-> !ref_out_r[deliver_index]);
`endif

endmodule
