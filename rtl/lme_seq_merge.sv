module lme_seq_merge #(
    parameter  int N       = 8,
    parameter  int KEY_W   = 68,
    localparam int INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic [      N-1:0]            i_valid,
    input  logic [      N-1:0][KEY_W-1:0] i_key,
    output logic                          o_valid,
    output logic [INDEX_W-1:0]            o_index
);

  // two compare levels per stage, groups of four and then the four group winners
  // inputs past N are never valid, so their compares fold away
  localparam int GROUPS = 4;
  localparam int SLOTS = GROUPS * 4;

  typedef struct packed {
    logic valid;
    logic [KEY_W-1:0] key;
    logic [INDEX_W-1:0] index;
  } candidate_t;

  // the smaller key wins, the first argument on a tie
  function automatic candidate_t better(candidate_t first, candidate_t second);
    if (!second.valid) begin
      return first;
    end
    if (!first.valid) begin
      return second;
    end
    return (first.key <= second.key) ? first : second;
  endfunction

  function automatic candidate_t best_of_four(candidate_t zero, candidate_t one, candidate_t two,
                                              candidate_t three);
    return better(better(zero, one), better(two, three));
  endfunction

  candidate_t [SLOTS-1:0] entry;
  candidate_t [GROUPS-1:0] group_nxt;
  logic [GROUPS-1:0] group_valid_r;
  logic [GROUPS-1:0][KEY_W-1:0] group_key_r;
  logic [GROUPS-1:0][INDEX_W-1:0] group_index_r;
  candidate_t [GROUPS-1:0] group_r;
  // the final key is not needed, only its port
  /* verilator lint_off UNUSEDSIGNAL */
  candidate_t final_nxt;
  /* verilator lint_on UNUSEDSIGNAL */
  logic final_valid_r;
  logic [INDEX_W-1:0] final_index_r;

  // inputs, padded to whole groups
  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      entry[i] = '0;
      if (i < N) begin
        entry[i].valid = i_valid[i];
        entry[i].key   = i_key[i];
        entry[i].index = INDEX_W'(i);
      end
    end
  end

  // stage one
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_nxt[g] = best_of_four(entry[4*g], entry[4*g+1], entry[4*g+2], entry[4*g+3]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_valid_r <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        group_valid_r[g] <= group_nxt[g].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int g = 0; g < GROUPS; g++) begin
      group_key_r[g]   <= group_nxt[g].key;
      group_index_r[g] <= group_nxt[g].index;
    end
  end

  // stage two
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_r[g] = '{valid: group_valid_r[g], key: group_key_r[g], index: group_index_r[g]};
    end
    final_nxt = best_of_four(group_r[0], group_r[1], group_r[2], group_r[3]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      final_valid_r <= 1'b0;
    end else begin
      final_valid_r <= final_nxt.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    final_index_r <= final_nxt.index;
  end

  assign o_valid = final_valid_r;
  assign o_index = final_index_r;

  // assertions
  if (N < 2 || N > SLOTS) begin : g_size_check
    $error("lme_seq_merge: N = %0d is outside 2 to %0d", N, SLOTS);
  end

  a_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> 32'(o_index) < N);

  a_valid_follows_inputs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|i_valid) |=> ##1 o_valid);

endmodule
