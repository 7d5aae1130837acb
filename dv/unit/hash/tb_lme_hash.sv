module tb_lme_hash
  import lme_pkg::*;
#(
    parameter int NUM_INSTRUMENTS = 16,
    parameter int CYCLES = 20000
);

  localparam int HASH_W = STATE_HASH_W;
  localparam int EPOCH_W = 32;
  localparam int WATCHDOG = 3 * CYCLES + 40 * NUM_INSTRUMENTS + 10000;
  localparam int MAX_RESTING = 24;
  localparam int INIT_BOUND = NUM_INSTRUMENTS / 2 + 64;

  typedef logic [HASH_W-1:0] hash_t;
  typedef logic [INSTR_IMAGE_W-1:0] instr_image_t;

  // a resting order's image and whether it is a stop type in the stop book
  typedef struct {
    ord_image_t image;
    bit stop;
  } order_t;

  typedef struct {
    bit valid;
    int instr;
    hash_t delta;
    bit checkpoint;
  } event_t;

  typedef struct {
    longint due;
    hash_t value;
    int unsigned epoch;
  } read_t;

  // stimulus settings, from plusargs
  int instr_used = NUM_INSTRUMENTS;
  int upd_pct = 70;
  int same_pct = 30;
  int instr_pct = 5;
  int gap_pct = 20;
  int checkpoint_pct = 1;
  int rd_pct = 20;
  int far_pct = 3;
  int resets = 1;

  logic clk = 1'b0;
  logic rst_n;
  logic core_en;
  logic upd_valid;
  instr_t upd_instr;
  logic upd_old_valid;
  logic upd_old_stop;
  ord_image_t upd_old_image;
  logic upd_new_valid;
  logic upd_new_stop;
  ord_image_t upd_new_image;
  logic upd_direct;
  hash_t upd_delta;
  price_t upd_last_change;
  logic checkpoint;
  logic rd_valid;
  instr_t rd_instr;
  logic rd_done;
  hash_t rd_value;
  logic [EPOCH_W-1:0] rd_epoch;
  logic init_done;

  always #5 clk = !clk;

  lme_hash #(
      .NUM_INSTRUMENTS(NUM_INSTRUMENTS)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_core_en        (core_en),
      .i_upd_valid      (upd_valid),
      .i_upd_instr      (upd_instr),
      .i_upd_old_valid  (upd_old_valid),
      .i_upd_old_stop   (upd_old_stop),
      .i_upd_old_image  (upd_old_image),
      .i_upd_new_valid  (upd_new_valid),
      .i_upd_new_stop   (upd_new_stop),
      .i_upd_new_image  (upd_new_image),
      .i_upd_direct     (upd_direct),
      .i_upd_delta      (upd_delta),
      .i_upd_last_change(upd_last_change),
      .i_checkpoint     (checkpoint),
      .i_rd_valid       (rd_valid),
      .i_rd_instr       (rd_instr),
      .o_rd_done        (rd_done),
      .o_rd_value       (rd_value),
      .o_rd_epoch       (rd_epoch),
      .o_init_done      (init_done)
  );

  // model
  hash_t cur[NUM_INSTRUMENTS];
  hash_t snap[NUM_INSTRUMENTS];
  int unsigned epoch;
  order_t book[NUM_INSTRUMENTS][$];
  instr_image_t instr_image[NUM_INSTRUMENTS];
  instr_image_t reset_image[NUM_INSTRUMENTS];
  event_t pipe[2];
  event_t presented;
  read_t reads[$];
  longint cycle = 0;
  int errors = 0;
  int last_instr = 0;

  // traffic counts, each must be seen for a pass
  int updates = 0;
  int direct_updates = 0;
  int back_to_back = 0;
  int one_apart = 0;
  int checkpoints = 0;
  int reads_done = 0;
  int reads_behind = 0;
  int reads_stopped = 0;
  int first_reads = 0;
  int resets_done = 0;
  int iceberg_updates = 0;
  int stop_updates = 0;
  int kind_changes = 0;
  int stop_kind_changes = 0;
  int last_changes = 0;
  int last_beside_orders = 0;
  int last_beside_delta = 0;
  longint last_update_cycle[NUM_INSTRUMENTS];
  longint enabled_count = 0;

  `include "tb_common.svh"

  task automatic fail(string message);
    errors++;
    if (errors <= 10) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  `include "tb_crc64.svh"

  function automatic hash_t crc64(logic [1023:0] data, int bits);
    return crc64_serial(data, bits);
  endfunction

  function automatic bit coin(int pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic image_t random_image();
    return image_t'(random_wide());
  endfunction

  // the last price is the top 8 bytes of the 40-byte instrument image
  function automatic price_t last_price_of(instr_image_t image);
    return image[IMAGE_W+:PRICE_W];
  endfunction

  // a stop type's image is 48 bytes, an iceberg's 40 and a plain order's the low 32, whatever
  // the bits above hold
  function automatic bit is_iceberg(order_t order);
    return !order.stop && order.image[IMAGE_W+:QTY_W] != '0;
  endfunction

  function automatic hash_t order_crc(order_t order);
    if (order.stop) return crc64(order.image, ORD_IMAGE_W);
    return is_iceberg(order) ? crc64(order.image, ICEBERG_IMAGE_W) : crc64(order.image, IMAGE_W);
  endfunction

  // bits above 255: a plain order's, with or without stray bits, an iceberg's, or a stop type's
  // ord_type and trigger
  function automatic order_t random_order();
    order_t order;
    int pick;
    order.image = ord_image_t'(random_wide());
    order.stop = 1'b0;
    pick = $urandom_range(5);
    case (pick)
      0: order.image[ORD_IMAGE_W-1:IMAGE_W] = '0;
      1: order.image[IMAGE_W+:QTY_W] = '0;
      2, 3: order.image[IMAGE_W+:QTY_W] = order.image[IMAGE_W+:QTY_W] | 32'h1;
      default: begin
        order.stop = 1'b1;
        order.image[IMAGE_W+:64] = {56'h0, 8'($urandom_range(3, 2))};
        // a stop rests with no price
        if (order.image[IMAGE_W+:8] == 8'(ORD_STOP)) order.image[64+:PRICE_W] = '0;
      end
    endcase
    return order;
  endfunction

  // the same order after a fill, refresh or replace; a stop type may also trigger and rest
  function automatic order_t changed_order(order_t order);
    order_t changed;
    changed = order;
    changed.image[255:224] = changed.image[255:224] ^ ($urandom() | 32'h1);
    if (order.stop) begin
      if (coin(30)) begin
        changed.image[IMAGE_W+64+:PRICE_W] = {$urandom(), $urandom()};
      end else if (coin(30)) begin
        changed.stop = 1'b0;
        changed.image[ORD_IMAGE_W-1:IMAGE_W] = '0;
      end
    end else if (coin(50)) begin
      changed.image[ORD_IMAGE_W-1:IMAGE_W] = random_order().image[ORD_IMAGE_W-1:IMAGE_W];
      changed.image[IMAGE_W+:QTY_W] = 32'($urandom_range(1)) * ($urandom() | 32'h1);
    end
    return changed;
  endfunction

  function automatic hash_t recompute(int instr);
    hash_t value;
    value = crc64(instr_image[instr], INSTR_IMAGE_W) ^ crc64(reset_image[instr], INSTR_IMAGE_W);
    for (int k = 0; k < book[instr].size(); k++) value ^= order_crc(book[instr][k]);
    return value;
  endfunction

  function automatic void model_reset();
    for (int i = 0; i < NUM_INSTRUMENTS; i++) begin
      cur[i]  = '0;
      snap[i] = '0;
      book[i].delete();
      instr_image[i] = reset_image[i];
      last_update_cycle[i] = -10;
    end
    epoch   = 0;
    pipe[0] = '{default: 0};
    pipe[1] = '{default: 0};
    reads.delete();
  endfunction

  function automatic int pick_instr();
    if (coin(same_pct)) return last_instr;
    return $urandom_range(instr_used - 1);
  endfunction

  // a move of the last price, presented as the xor of the old and new price
  function automatic price_t move_last(int instr);
    price_t next;
    price_t change;
    next = coin(10) ? '0 : {$urandom(), $urandom()};
    change = last_price_of(instr_image[instr]) ^ next;
    instr_image[instr][IMAGE_W+:PRICE_W] = next;
    return change;
  endfunction

  // one insert, removal or change on the model book, or an instrument change, each with or
  // without a move of the last price beside it
  task automatic make_update();
    int instr;
    int k;
    int op;
    order_t old_order;
    order_t new_order;
    instr_image_t start;
    instr_image_t held;
    instr_image_t moved;
    instr = pick_instr();
    last_instr = instr;
    start = instr_image[instr];
    held = start;
    upd_valid = 1'b1;
    upd_instr = instr_t'(instr);
    upd_old_valid = 1'b0;
    upd_new_valid = 1'b0;
    old_order = random_order();
    new_order = random_order();
    op = $urandom_range(99);
    if (op < instr_pct) begin
      // pre-trade's delta over both 40-byte images with the last price zeroed in each
      if (coin(70)) begin
        moved = instr_image[instr];
        moved[64*$urandom_range(3)+:64] = {$urandom(), $urandom()};
        instr_image[instr] = moved;
        held[IMAGE_W+:PRICE_W] = '0;
        moved[IMAGE_W+:PRICE_W] = '0;
        upd_direct = 1'b1;
        upd_delta = crc64(held, INSTR_IMAGE_W) ^ crc64(moved, INSTR_IMAGE_W);
        // images beside a delta are not read
        old_order.stop = 1'($urandom());
        new_order.stop = 1'($urandom());
        upd_old_valid = 1'($urandom());
        upd_new_valid = 1'($urandom());
        direct_updates++;
        if (coin(50)) begin
          upd_last_change = move_last(instr);
          last_beside_delta++;
        end
      end else begin
        upd_last_change = move_last(instr);
      end
    end else if (op < instr_pct + 1) begin
      // an update with neither image changes nothing
    end else begin
      if (book[instr].size() == 0 || (book[instr].size() < MAX_RESTING && coin(45))) begin
        upd_new_valid = 1'b1;
        book[instr].push_back(new_order);
      end else begin
        k = $urandom_range(book[instr].size() - 1);
        upd_old_valid = 1'b1;
        old_order = book[instr][k];
        if (coin(50)) begin
          book[instr].delete(k);
        end else begin
          upd_new_valid = 1'b1;
          new_order = changed_order(old_order);
          book[instr][k] = new_order;
          if (is_iceberg(old_order) != is_iceberg(new_order)) kind_changes++;
          if (old_order.stop != new_order.stop) stop_kind_changes++;
        end
      end
      // a fill moves the last price in the same update
      if (coin(15)) begin
        upd_last_change = move_last(instr);
        last_beside_orders++;
      end
    end
    upd_old_image = old_order.image;
    upd_old_stop = old_order.stop;
    upd_new_image = new_order.image;
    upd_new_stop = new_order.stop;
    if (upd_last_change != '0) last_changes++;
    presented.valid = 1'b1;
    presented.instr = instr;
    // the instrument's term from its full 40-byte images, whatever parts the unit was given
    presented.delta = crc64(start, INSTR_IMAGE_W) ^ crc64(instr_image[instr], INSTR_IMAGE_W);
    if (!upd_direct) begin
      presented.delta ^= (upd_old_valid ? order_crc(old_order) : '0) ^
          (upd_new_valid ? order_crc(new_order) : '0);
    end
    if ((upd_old_valid && is_iceberg(old_order)) || (upd_new_valid && is_iceberg(new_order))) begin
      iceberg_updates++;
    end
    if ((upd_old_valid && old_order.stop) || (upd_new_valid && new_order.stop)) stop_updates++;
  endtask

  task automatic drive_idle();
    core_en = 1'b1;
    upd_valid = 1'b0;
    upd_instr = '0;
    upd_old_valid = 1'b0;
    upd_old_stop = 1'b0;
    upd_old_image = '0;
    upd_new_valid = 1'b0;
    upd_new_stop = 1'b0;
    upd_new_image = '0;
    upd_direct = 1'b0;
    upd_delta = '0;
    upd_last_change = '0;
    checkpoint = 1'b0;
    rd_valid = 1'b0;
    rd_instr = '0;
    presented = '{default: 0};
  endtask

  task automatic drive_read(int instr);
    rd_valid = 1'b1;
    rd_instr = instr_t'(instr);
  endtask

  // inputs of one cycle; with the enable low the core inputs carry random values, never taken
  task automatic drive_cycle(bit traffic, bit first_after_init);
    drive_idle();
    core_en = first_after_init || ($urandom_range(99) >= gap_pct);
    if (!core_en) begin
      upd_valid = 1'($urandom());
      upd_instr = instr_t'($urandom());
      upd_old_valid = 1'($urandom());
      upd_new_valid = 1'($urandom());
      upd_old_stop = 1'($urandom());
      upd_new_stop = 1'($urandom());
      upd_old_image = random_order().image;
      upd_new_image = random_order().image;
      upd_direct = 1'($urandom());
      upd_delta = {$urandom(), $urandom()};
      upd_last_change = {$urandom(), $urandom()};
      checkpoint = 1'($urandom());
    end else if (traffic && init_done) begin
      if (first_after_init || coin(upd_pct)) begin
        make_update();
      end
      if ($urandom_range(999) < 10 * checkpoint_pct) begin
        checkpoint = 1'b1;
        presented.checkpoint = 1'b1;
      end
    end
    if (first_after_init || coin(rd_pct)) begin
      if (coin(far_pct)) begin
        drive_read(NUM_INSTRUMENTS + $urandom_range(100));
      end else begin
        drive_read($urandom_range(instr_used - 1));
      end
    end
  endtask

  // the edge: reads see the state before this edge's commit, updates commit two cycles after
  // the enabled cycle that takes them, and a checkpoint after the update beside it
  task automatic model_edge();
    int instr;
    if (rst_n && rd_valid) begin
      instr = (32'(rd_instr) < NUM_INSTRUMENTS) ? 32'(rd_instr) : 0;
      reads.push_back('{due: cycle + 2, value: snap[instr], epoch: epoch});
      if (snap[instr] != cur[instr]) reads_behind++;
      if (!core_en) reads_stopped++;
    end
    if (!rst_n) begin
      model_reset();
    end else begin
      // only an enabled cycle takes an update; the two stages behind drain in every cycle
      if (pipe[1].valid) begin
        cur[pipe[1].instr] ^= pipe[1].delta;
      end
      if (pipe[1].checkpoint) begin
        for (int i = 0; i < NUM_INSTRUMENTS; i++) snap[i] = cur[i];
        epoch++;
      end
      pipe[1] = pipe[0];
      pipe[0] = core_en ? presented : '{default: 0};
      if (core_en) begin
        enabled_count++;
        if (presented.valid) begin
          updates++;
          if (last_update_cycle[presented.instr] == cycle - 1) back_to_back++;
          if (last_update_cycle[presented.instr] == cycle - 2) one_apart++;
          last_update_cycle[presented.instr] = cycle;
        end
        if (presented.checkpoint) checkpoints++;
      end
    end
    cycle++;
  endtask

  task automatic check_outputs();
    bit due;
    due = (reads.size() != 0) && (reads[0].due == cycle);
    if (rd_done && !due) begin
      fail("readout done without a request two cycles earlier");
    end else if (!rd_done && due) begin
      fail("readout request not answered after two cycles");
      void'(reads.pop_front());
    end else if (rd_done) begin
      if (rd_value !== reads[0].value || rd_epoch !== EPOCH_W'(reads[0].epoch)) begin
        fail($sformatf("readout %h epoch %0d", rd_value, rd_epoch));
        fail($sformatf("expected %h epoch %0d", reads[0].value, reads[0].epoch));
      end
      reads_done++;
      void'(reads.pop_front());
    end
  endtask

  // one cycle: check the registered outputs, drive, and take the edge
  task automatic step(bit traffic, bit first_after_init);
    @(negedge clk);
    check_outputs();
    drive_cycle(traffic, first_after_init);
    @(posedge clk);
    model_edge();
  endtask

  task automatic reset_and_init();
    int enabled;
    int length;
    length = $urandom_range(3, 1);
    repeat (length) begin
      @(negedge clk);
      check_outputs();
      drive_idle();
      core_en = 1'($urandom());
      rd_valid = 1'($urandom());
      rst_n = 1'b0;
      @(posedge clk);
      model_edge();
    end
    enabled = 0;
    @(negedge clk);
    check_outputs();
    rst_n = 1'b1;
    forever begin
      drive_cycle(1'b0, 1'b0);
      if (core_en) enabled++;
      @(posedge clk);
      model_edge();
      @(negedge clk);
      check_outputs();
      if (init_done) break;
    end
    if (enabled > INIT_BOUND) begin
      fail($sformatf("init sweep took %0d enabled cycles, bound %0d", enabled, INIT_BOUND));
    end
    // the first cycle after init: a read and an update
    drive_cycle(1'b1, 1'b1);
    first_reads++;
    @(posedge clk);
    model_edge();
  endtask

  task automatic drain();
    while (pipe[0].valid || pipe[0].checkpoint || pipe[1].valid || pipe[1].checkpoint) begin
      step(1'b0, 1'b0);
    end
    repeat (2) step(1'b0, 1'b0);
  endtask

  task automatic final_check();
    // drain, take a last checkpoint, and read every instrument back to back
    drain();
    @(negedge clk);
    check_outputs();
    drive_idle();
    checkpoint = 1'b1;
    presented.checkpoint = 1'b1;
    @(posedge clk);
    model_edge();
    drain();
    for (int i = 0; i < NUM_INSTRUMENTS; i++) begin
      if (cur[i] !== recompute(i)) begin
        fail($sformatf("model of instrument %0d is not the xor of its images", i));
      end
      if (snap[i] !== cur[i]) begin
        fail($sformatf("model checkpoint of instrument %0d misses updates", i));
      end
    end
    for (int i = 0; i < NUM_INSTRUMENTS; i++) begin
      @(negedge clk);
      check_outputs();
      drive_idle();
      core_en = $urandom_range(99) >= gap_pct;
      drive_read(i);
      @(posedge clk);
      model_edge();
    end
    repeat (4) step(1'b0, 1'b0);
  endtask

  initial begin
    int reset_count;
    bit enough;
    void'($value$plusargs("instr_used=%d", instr_used));
    void'($value$plusargs("upd_pct=%d", upd_pct));
    void'($value$plusargs("same_pct=%d", same_pct));
    void'($value$plusargs("instr_pct=%d", instr_pct));
    void'($value$plusargs("gap_pct=%d", gap_pct));
    void'($value$plusargs("checkpoint_pct=%d", checkpoint_pct));
    void'($value$plusargs("rd_pct=%d", rd_pct));
    void'($value$plusargs("far_pct=%d", far_pct));
    void'($value$plusargs("resets=%d", resets));
    if (instr_used > NUM_INSTRUMENTS) instr_used = NUM_INSTRUMENTS;

    // the reference crc against the published check value
    if (crc64(image_t'(72'h39_3837_3635_3433_3231), 72) !== 64'h995D_C9BB_DF19_39FA) begin
      fail("bit-serial crc misses the check value");
    end

    // the image at reset has last price 0
    for (int i = 0; i < NUM_INSTRUMENTS; i++) reset_image[i] = {PRICE_W'(0), random_image()};
    model_reset();
    drive_idle();
    rst_n = 1'b0;
    reset_and_init();

    reset_count = 0;
    for (int c = 0; c < CYCLES; c++) begin
      if (reset_count < resets && c == (reset_count + 1) * CYCLES / (resets + 1)) begin
        reset_and_init();
        reset_count++;
        resets_done++;
      end else begin
        step(1'b1, 1'b0);
      end
    end
    final_check();

    $display("updates %0d, direct %0d, back to back %0d, one apart %0d", updates, direct_updates,
             back_to_back, one_apart);
    $display("checkpoints %0d, reads %0d, behind the live value %0d, while stopped %0d",
             checkpoints, reads_done, reads_behind, reads_stopped);
    $display("first reads after init %0d, resets %0d", first_reads, resets_done);
    $display("updates with an iceberg image %0d, plain to iceberg or back %0d", iceberg_updates,
             kind_changes);
    $display("updates with a stop image %0d, stop to plain %0d", stop_updates, stop_kind_changes);
    $display("last price moves %0d, beside order images %0d, beside a delta %0d", last_changes,
             last_beside_orders, last_beside_delta);
    enough = updates > CYCLES / 10 && back_to_back > 0 && one_apart > 0 && reads_done > 0;
    enough = enough && (checkpoint_pct == 0 || reads_behind > 0);
    enough = enough && (instr_pct == 0 || direct_updates > 0);
    enough = enough && (gap_pct == 0 || reads_stopped > 0) && resets_done == resets;
    enough = enough && (upd_pct == 0 || (iceberg_updates > 0 && kind_changes > 0));
    enough = enough && (upd_pct == 0 || (stop_updates > 0 && stop_kind_changes > 0
        && last_beside_orders > 0));
    enough = enough && (instr_pct == 0 || (last_changes > 0 && last_beside_delta > 0));
    finish_test(enough);
  end

endmodule
