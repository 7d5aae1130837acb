module lme_ram_pdp
  import lme_ram_pkg::*;
#(
    parameter  int WIDTH       = 32,
    parameter  int DEPTH       = 64,
    parameter  int WB_DEPTH    = 4,
    parameter  int HOLD_MARGIN = 2,
    parameter  int ADDR_COPIES = 1,
    localparam int ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_en,
    input  logic                               i_rd_valid,
    input  logic [ADDR_COPIES-1:0][ADDR_W-1:0] i_rd_addr,
    output logic [      WIDTH-1:0]             o_rd_data,
    input  logic                               i_wr_valid,
    input  logic [     ADDR_W-1:0]             i_wr_addr,
    input  logic [      WIDTH-1:0]             i_wr_data,
    output logic                               o_hold
);

  localparam int BANKS = 2;
  localparam int BANK_DEPTH = (DEPTH + 1) / 2;
  localparam int BANK_ADDR_W = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;
  // o_hold follows the buffer one cycle behind the staged write, so one more write
  // than WB_DEPTH - HOLD_MARGIN can be in flight when it rises
  localparam int ENTRIES = WB_DEPTH + 1;
  localparam int ENTRY_W = $clog2(ENTRIES);
  localparam int COUNT_W = $clog2(ENTRIES + 1);
  localparam int HOLD_LEVEL = WB_DEPTH - HOLD_MARGIN;
  // the limit of lme_ram_sp, below which a bank is built from flops
  localparam bit FLOP_BANKS = ram_uses_flops(WIDTH, BANK_DEPTH);
  localparam int GROUPS = ram_pdp_groups(WIDTH, DEPTH);

  // write stage
  // a write is registered before it reaches a bank, so that the user's late write
  // address never drives the macro pins; reads forward from it meanwhile
  logic stage_valid_r;
  logic [ADDR_W-1:0] stage_addr_r;
  logic [WIDTH-1:0] stage_data_r;

  // write buffer
  logic [ENTRIES-1:0] entry_valid_r;
  logic [ENTRIES-1:0] entry_valid_nxt;
  logic [ADDR_W-1:0] entry_addr_r[ENTRIES];
  logic [WIDTH-1:0] entry_data_r[ENTRIES];
  // older_r[i][j] is set when entry i was written before entry j
  logic [ENTRIES-1:0] older_r[ENTRIES];
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;

  // read forwarding
  logic forward_r;
  logic forward_nxt;
  logic [WIDTH-1:0] forward_data_r;
  logic [WIDTH-1:0] forward_data_nxt;
  logic read_bank_r;

  // per-cycle decisions
  logic read_bank;
  logic write_bank;
  logic [BANKS-1:0] bank_read;
  logic [BANKS-1:0] bank_pending;
  logic [ENTRIES-1:0] entry_bank_match[BANKS];
  logic [ENTRIES-1:0] drain_oldest[BANKS];
  logic [BANKS-1:0] drain;
  logic [ENTRIES-1:0] drain_entries;
  logic [ADDR_W-1:0] drain_addr[BANKS];
  logic [WIDTH-1:0] drain_data[BANKS];
  logic write_direct;
  logic write_buffered;
  logic [ENTRIES-1:0] write_hit;
  logic coalesce;
  logic [ENTRIES-1:0] entry_free;
  logic free_found;
  logic [ENTRY_W-1:0] free_index;
  logic allocate;
  logic [ENTRIES-1:0] read_hit;

  // bank ports
  logic [BANKS-1:0] bank_write;
  logic [BANKS-1:0] bank_we;
  logic [WIDTH-1:0] bank_rdata[BANKS];

  // read address and request as the groups of tiles take them
  logic [ADDR_W-1:0] read_addr;
  // read by macro banks only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [GROUPS-1:0][ADDR_W-1:0] group_read_addr;
  logic group_read_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  assign read_addr = i_rd_addr[0];

  if (GROUPS > 1 && ADDR_COPIES == 1) begin : g_shared_read
    // the groups' copies of the bank select stop at these wires, rather than each
    // copying the user's read logic
    (* keep *) logic [ADDR_W-1:0] addr_kept;
    (* keep *) logic valid_kept;

    assign addr_kept = i_rd_addr[0];
    assign valid_kept = i_rd_valid;
    assign group_read_addr = {GROUPS{addr_kept}};
    assign group_read_valid = valid_kept;
  end else if (GROUPS > 1) begin : g_copied_read
    (* keep *) logic valid_kept;

    assign valid_kept = i_rd_valid;
    assign group_read_addr = i_rd_addr;
    assign group_read_valid = valid_kept;
  end else begin : g_single_read
    assign group_read_addr = i_rd_addr[0];
    assign group_read_valid = i_rd_valid;
  end

  assign read_bank  = read_addr[0];
  assign write_bank = stage_addr_r[0];
  assign bank_read  = i_rd_valid ? (BANKS'(1) << read_bank) : BANKS'(0);

  // oldest pending entry of each bank
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        entry_bank_match[b][i] = entry_valid_r[i] && (entry_addr_r[i][0] == 1'(b));
      end
      bank_pending[b] = |entry_bank_match[b];
      drain_addr[b]   = '0;
      drain_data[b]   = '0;
      for (int i = 0; i < ENTRIES; i++) begin
        drain_oldest[b][i] = entry_bank_match[b][i];
        for (int j = 0; j < ENTRIES; j++) begin
          if (entry_bank_match[b][j] && older_r[j][i]) begin
            drain_oldest[b][i] = 1'b0;
          end
        end
        if (drain_oldest[b][i]) begin
          drain_addr[b] = entry_addr_r[i];
          drain_data[b] = entry_data_r[i];
        end
      end
      drain[b] = i_en && bank_pending[b] && !bank_read[b];
    end
    drain_entries = (drain[0] ? drain_oldest[0] : '0) | (drain[1] ? drain_oldest[1] : '0);
  end

  // write placement
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      write_hit[i] = entry_valid_r[i] && (entry_addr_r[i] == stage_addr_r) && !drain_entries[i];
      read_hit[i]  = entry_valid_r[i] && (entry_addr_r[i] == read_addr);
    end
    write_direct = i_en && stage_valid_r && !bank_pending[write_bank]
        && !(i_rd_valid && (read_bank == write_bank));
    write_buffered = i_en && stage_valid_r && !write_direct;
    coalesce = write_buffered && (|write_hit);
    entry_free = ~entry_valid_r | drain_entries;
    free_found = |entry_free;
    free_index = '0;
    for (int i = ENTRIES - 1; i >= 0; i--) begin
      if (entry_free[i]) begin
        free_index = ENTRY_W'(i);
      end
    end
    allocate = write_buffered && !coalesce && free_found;
  end

  always_comb begin
    entry_valid_nxt = entry_valid_r & ~drain_entries;
    if (allocate) begin
      entry_valid_nxt[free_index] = 1'b1;
    end
    count_nxt = count_r - COUNT_W'($countones(drain_entries)) + COUNT_W'(allocate);
  end

  // read forwarding: a write in the same cycle wins over the staged write, which wins over the buffer
  always_comb begin
    forward_nxt = 1'b1;
    forward_data_nxt = i_wr_data;
    if (!(i_wr_valid && (i_wr_addr == read_addr))) begin
      forward_data_nxt = stage_data_r;
      if (!(stage_valid_r && (stage_addr_r == read_addr))) begin
        forward_nxt = |read_hit;
        forward_data_nxt = '0;
        for (int i = 0; i < ENTRIES; i++) begin
          if (read_hit[i]) begin
            forward_data_nxt = entry_data_r[i];
          end
        end
      end
    end
  end

  // control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
      entry_valid_r <= '0;
      count_r <= '0;
      forward_r <= 1'b0;
      read_bank_r <= 1'b0;
      for (int i = 0; i < ENTRIES; i++) begin
        older_r[i] <= '0;
      end
    end else if (i_en) begin
      stage_valid_r <= i_wr_valid;
      entry_valid_r <= entry_valid_nxt;
      count_r <= count_nxt;
      if (i_rd_valid) begin
        forward_r   <= forward_nxt;
        read_bank_r <= read_bank;
      end
      if (allocate) begin
        for (int i = 0; i < ENTRIES; i++) begin
          older_r[i][free_index] <= (ENTRY_W'(i) != free_index);
        end
        older_r[free_index] <= '0;
      end
    end
  end

  // data registers
  always_ff @(posedge i_clk) begin
    if (i_en && i_rd_valid) begin
      forward_data_r <= forward_data_nxt;
    end
    if (i_en && i_wr_valid) begin
      stage_addr_r <= i_wr_addr;
      stage_data_r <= i_wr_data;
    end
    for (int i = 0; i < ENTRIES; i++) begin
      if ((allocate && (free_index == ENTRY_W'(i))) || (coalesce && write_hit[i])) begin
        entry_addr_r[i] <= stage_addr_r;
        entry_data_r[i] <= stage_data_r;
      end
    end
  end

  // bank access
  // a read takes its bank, and a bank that is not read writes its oldest pending entry, or
  // else the staged write when it is for that bank, so the write side comes from registers
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_write[b] = bank_pending[b] || (stage_valid_r && (write_bank == 1'(b)));
      bank_we[b] = i_en && !bank_read[b] && bank_write[b];
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic [BANK_ADDR_W-1:0] write_addr;
    logic [WIDTH-1:0] write_data;

    assign write_addr = BANK_ADDR_W'({1'b0, bank_pending[b] ? drain_addr[b] : stage_addr_r} >> 1);
    assign write_data = bank_pending[b] ? drain_data[b] : stage_data_r;

    if (FLOP_BANKS) begin : g_flops
      // a bank of flops reads at the read address itself, so that the late read address
      // skips the bank's address mux
      logic [WIDTH-1:0] mem_r[BANK_DEPTH];
      logic [WIDTH-1:0] rdata_r;

      always_ff @(posedge i_clk) begin
        if (bank_we[b]) begin
          mem_r[write_addr] <= write_data;
        end
        if (i_en && bank_read[b]) begin
          rdata_r <= mem_r[BANK_ADDR_W'({1'b0, read_addr} >> 1)];
        end
      end

      assign bank_rdata[b] = rdata_r;

    end else begin : g_macros
      logic [GROUPS-1:0] group_en;
      logic [GROUPS-1:0] group_we;
      logic [GROUPS-1:0][BANK_ADDR_W-1:0] group_addr;
      // the groups' copies stop at the write side rather than each copying the buffer logic
      (* keep *) logic write_kept;
      (* keep *) logic [BANK_ADDR_W-1:0] write_addr_kept;

      assign write_kept = bank_write[b];
      assign write_addr_kept = write_addr;

      // each group of tiles takes its own copy of the final select
      for (genvar g = 0; g < GROUPS; g++) begin : g_group
        logic read;
        logic [BANK_ADDR_W-1:0] read_word;

        assign read = group_read_valid && (group_read_addr[g][0] == 1'(b));
        assign read_word = BANK_ADDR_W'({1'b0, group_read_addr[g]} >> 1);

        if (GROUPS > 1) begin : g_apart
          // the copies are equal, and kept apart so that no gate drives every tile
          (* dont_touch = "true" *) logic en;
          (* dont_touch = "true" *) logic we;
          (* dont_touch = "true" *) logic [BANK_ADDR_W-1:0] addr;

          assign en = i_en && (read || write_kept);
          assign we = i_en && !read && write_kept;
          assign addr = read ? read_word : write_addr_kept;
          assign group_en[g] = en;
          assign group_we[g] = we;
          assign group_addr[g] = addr;
        end else begin : g_whole
          assign group_en[g] = i_en && (read || write_kept);
          assign group_we[g] = i_en && !read && write_kept;
          assign group_addr[g] = read ? read_word : write_addr_kept;
        end
      end

      lme_ram_sp #(
          .WIDTH (WIDTH),
          .DEPTH (BANK_DEPTH),
          .COPIES(GROUPS)
      ) u_bank (
          .i_clk  (i_clk),
          .i_en   (group_en),
          .i_we   (group_we),
          .i_addr (group_addr),
          .i_wdata(write_data),
          .o_rdata(bank_rdata[b])
      );
    end
  end

  assign o_rd_data = forward_r ? forward_data_r : bank_rdata[read_bank_r];
  assign o_hold = count_r > COUNT_W'(HOLD_LEVEL);

  // assertions
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write_buffered && !coalesce |-> free_found);

  a_count_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) == $countones(
      entry_valid_r
  ));

  // one entry per address keeps forwarding and draining free of stale data
  for (genvar i = 0; i < ENTRIES; i++) begin : g_unique
    for (genvar j = i + 1; j < ENTRIES; j++) begin : g_pair
      a_unique_address :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !(entry_valid_r[i] && entry_valid_r[j] && (entry_addr_r[i] == entry_addr_r[j])));
    end
  end

  a_bank_single_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(write_direct && drain[write_bank]) && !(write_direct && bank_read[write_bank]));

  // the banks' write enables are exactly the writes that the buffer logic places
  for (genvar b = 0; b < BANKS; b++) begin : g_write_check
    a_bank_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        bank_we[b] == (drain[b] || (write_direct && (write_bank == 1'(b)))));
  end

  for (genvar k = 1; k < ADDR_COPIES; k++) begin : g_copy_check
    a_copies_agree :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rd_valid |-> i_rd_addr[k] == i_rd_addr[0]);
  end

  if (ADDR_COPIES != 1 && ADDR_COPIES != GROUPS) begin : g_bad_copies
    $error("lme_ram_pdp: ADDR_COPIES must be 1 or %0d", GROUPS);
  end

  if (HOLD_MARGIN < 1 || HOLD_MARGIN > WB_DEPTH) begin : g_bad_margin
    $error("lme_ram_pdp: HOLD_MARGIN must be between 1 and WB_DEPTH");
  end

endmodule
