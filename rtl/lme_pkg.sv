package lme_pkg;

  // builds
  localparam int ALLOC_PRICE_TIME = 0;
  localparam int ALLOC_PRO_RATA = 1;

  // field widths
  localparam int SEQ_W = 64;
  localparam int TIME_W = 64;
  localparam int PRICE_W = 64;
  localparam int QTY_W = 32;
  localparam int HANDLE_W = 32;
  localparam int CLORD_W = 64;
  localparam int PART_W = 16;
  localparam int INSTR_W = 16;
  localparam int STP_GROUP_W = 16;
  localparam int PORT_W = 4;
  localparam int POS_W = 13;
  localparam int CYCLE_W = 64;
  localparam int MDSEQ_W = 32;
  localparam int TBL_WORDS = 9;
  localparam int TBL_DATA_W = 32 * TBL_WORDS;
  localparam int EVIDX_W = 32;
  localparam int REASON_W = 8;
  localparam int TICKS_W = 32;
  localparam int STATE_HASH_W = 64;
  localparam int IMAGE_W = 256;
  localparam int ICEBERG_IMAGE_W = IMAGE_W + 2 * QTY_W;
  localparam int ORD_IMAGE_W = IMAGE_W + 2 * PRICE_W;
  localparam int INSTR_IMAGE_W = IMAGE_W + PRICE_W;
  localparam int MAX_GATEWAYS = 16;

  // streams
  localparam int GW_DATA_W = 64;
  localparam int MSG_BEATS = 8;
  localparam int MSG_BITS = GW_DATA_W * MSG_BEATS;
  localparam int RPT_BEATS = 6;
  localparam int RPT_BITS = GW_DATA_W * RPT_BEATS;
  localparam int MD_DATA_W = 128;
  localparam int MD_MAX_BEATS = 3;
  localparam int MD_BITS = MD_DATA_W * MD_MAX_BEATS;
  localparam int JNL_DATA_W = 256;
  localparam int JNL_BEATS = 2;
  localparam int JNL_BITS = JNL_DATA_W * JNL_BEATS;
  localparam int AXIL_ADDR_W = 16;
  localparam int AXIL_DATA_W = 32;
  localparam int AXIL_STRB_W = AXIL_DATA_W / 8;

  // register fields
  localparam int HOLD_W_BITS = 14;
  localparam int RATE_WINDOW_W = 32;
  localparam int RATE_LIMIT_W = 16;
  localparam int TBL_INDEX_W = 16;
  localparam int HASH_EPOCH_W = 32;
  localparam int ADMIN_ERROR_SEQ_W = AXIL_DATA_W - REASON_W;

  // sequencing constants, in nanoseconds
  localparam longint unsigned SEQ_D_NS = 64;
  localparam longint unsigned HOLD_W_MAX_NS = 10_000;
  localparam longint unsigned ROTATE_NS = 1_000;
  localparam longint unsigned TS_AHEAD_MAX_NS = 1_000_000;

  // cycles for which the release window keeps its value after the late window falls
  localparam int SEQ_W_FALL_CYCLES = 8;

  // ladder
  localparam int WORD_TICKS = 64;
  localparam int WORD_BITS = $clog2(WORD_TICKS);
  localparam int MAX_LADDER_TICKS = 8192;

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [TIME_W-1:0] time_ns_t;
  typedef logic signed [PRICE_W-1:0] price_t;
  typedef logic [QTY_W-1:0] qty_t;
  typedef logic [HANDLE_W-1:0] handle_t;
  typedef logic [CLORD_W-1:0] clord_t;
  typedef logic [PART_W-1:0] part_t;
  typedef logic [INSTR_W-1:0] instr_t;
  typedef logic [STP_GROUP_W-1:0] stp_group_t;
  typedef logic [PORT_W-1:0] port_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic [CYCLE_W-1:0] cycle_t;
  typedef logic [MDSEQ_W-1:0] mdseq_t;
  typedef logic [EVIDX_W-1:0] evidx_t;
  typedef logic [STATE_HASH_W-1:0] state_hash_t;
  typedef logic [IMAGE_W-1:0] image_t;
  typedef logic [ORD_IMAGE_W-1:0] ord_image_t;

  // order message fields
  typedef enum logic [7:0] {
    MSG_NONE        = 8'd0,
    MSG_NEW         = 8'd1,
    MSG_CANCEL      = 8'd2,
    MSG_REPLACE     = 8'd3,
    MSG_MASS_CANCEL = 8'd4
  } msg_type_e;

  typedef enum logic [0:0] {
    SIDE_BUY  = 1'b0,
    SIDE_SELL = 1'b1
  } side_e;

  typedef enum logic [1:0] {
    ORD_LIMIT      = 2'd0,
    ORD_MARKET     = 2'd1,
    ORD_STOP       = 2'd2,
    ORD_STOP_LIMIT = 2'd3
  } ord_type_e;

  typedef enum logic [1:0] {
    TIF_DAY = 2'd0,
    TIF_IOC = 2'd1,
    TIF_FOK = 2'd2
  } tif_e;

  typedef enum logic [7:0] {
    SCOPE_PARTICIPANT = 8'd0,
    SCOPE_PART_INSTR  = 8'd1
  } mc_scope_e;

  // scope byte of a cancel made by the mass-cancel walker
  localparam logic [7:0] WALK_SCOPE = 8'hFF;

  // sequenced record kinds
  typedef enum logic [3:0] {
    KIND_GATEWAY    = 4'd0,
    KIND_REJECT     = 4'd1,
    KIND_ADMIN      = 4'd2,
    KIND_DISCONNECT = 4'd3
  } kind_e;

  typedef enum logic [7:0] {
    ADMIN_NONE          = 8'd0,
    ADMIN_INSTR_REF     = 8'd1,
    ADMIN_INSTR_TICK    = 8'd2,
    ADMIN_INSTR_LIMITS  = 8'd3,
    ADMIN_INSTR_PROTECT = 8'd4,
    ADMIN_INSTR_PHASE   = 8'd5,
    ADMIN_INSTR_ENABLE  = 8'd6,
    ADMIN_PART_CONFIG   = 8'd7,
    ADMIN_INSTR_CANCEL  = 8'd8,
    ADMIN_PART_CANCEL   = 8'd9,
    ADMIN_SNAPSHOT      = 8'd10,
    ADMIN_CHECKPOINT    = 8'd11
  } admin_op_e;

  typedef enum logic [2:0] {
    PHASE_CLOSED     = 3'd0,
    PHASE_PRE_OPEN   = 3'd1,
    PHASE_CONTINUOUS = 3'd2,
    PHASE_HALTED     = 3'd3,
    PHASE_CLOSING    = 3'd4
  } phase_e;

  typedef enum logic [1:0] {
    STP_CANCEL_NEWEST = 2'd0,
    STP_CANCEL_OLDEST = 2'd1,
    STP_CANCEL_BOTH   = 2'd2
  } stp_mode_e;

  // scope byte of PART_CONFIG
  typedef struct packed {
    port_t home;
    logic spare;
    stp_mode_e stp_mode;
    logic enable;
  } part_config_t;

  // reason codes
  typedef enum logic [REASON_W-1:0] {
    RSN_NONE             = 8'd0,
    RSN_LENGTH           = 8'd1,
    RSN_FIELD            = 8'd2,
    RSN_PARTICIPANT      = 8'd3,
    RSN_INSTRUMENT       = 8'd4,
    RSN_QUANTITY         = 8'd5,
    RSN_HOME_GATEWAY     = 8'd6,
    RSN_TS_REGRESSION    = 8'd7,
    RSN_TS_AHEAD         = 8'd8,
    RSN_RATE             = 8'd9,
    RSN_INSTR_DISABLED   = 8'd16,
    RSN_PART_DISABLED    = 8'd17,
    RSN_PHASE            = 8'd18,
    RSN_MAX_QTY          = 8'd19,
    RSN_LOT              = 8'd20,
    RSN_TICK             = 8'd21,
    RSN_LADDER           = 8'd22,
    RSN_BAND             = 8'd23,
    RSN_STORE_FULL       = 8'd24,
    RSN_ADMIN            = 8'd25,
    RSN_LEVELS_FULL      = 8'd32,
    RSN_UNKNOWN_HANDLE   = 8'd33,
    RSN_REPLACE_FILLED   = 8'd34,
    RSN_NO_LIQUIDITY     = 8'd35,
    RSN_FOK_UNFILLABLE   = 8'd36,
    RSN_SELF_TRADE       = 8'd37,
    RSN_STOP_PRICE       = 8'd38,
    RSN_IOC_REMAINDER    = 8'd48,
    RSN_MARKET_REMAINDER = 8'd49,
    RSN_MASS_CANCEL      = 8'd50,
    RSN_DISCONNECT       = 8'd51,
    RSN_PURGE            = 8'd52,
    RSN_EXPIRY           = 8'd53,
    RSN_INSTR_CANCEL     = 8'd54
  } reason_e;

  // axi4-lite register port, manager to subordinate and back
  typedef struct packed {
    logic awvalid;
    logic [AXIL_ADDR_W-1:0] awaddr;
    logic wvalid;
    logic [AXIL_DATA_W-1:0] wdata;
    logic [AXIL_STRB_W-1:0] wstrb;
    logic bready;
    logic arvalid;
    logic [AXIL_ADDR_W-1:0] araddr;
    logic rready;
  } axil_req_t;

  typedef struct packed {
    logic awready;
    logic wready;
    logic bvalid;
    logic [1:0] bresp;
    logic arready;
    logic rvalid;
    logic [AXIL_DATA_W-1:0] rdata;
    logic [1:0] rresp;
  } axil_rsp_t;

  // replay error codes of STATUS[15:8]
  typedef enum logic [7:0] {
    RPL_ERR_NONE    = 8'd0,
    RPL_ERR_FRAMING = 8'd1,
    RPL_ERR_CHECK   = 8'd2,
    RPL_ERR_GAP     = 8'd3,
    RPL_ERR_PAST    = 8'd4
  } replay_error_e;

  // execution report types
  typedef enum logic [7:0] {
    RPT_ACK         = 8'd1,
    RPT_REJECT      = 8'd2,
    RPT_FILL        = 8'd3,
    RPT_CANCELED    = 8'd4,
    RPT_UNSOLICITED = 8'd5,
    RPT_REPLACED    = 8'd6,
    RPT_MASS_ACK    = 8'd7,
    RPT_TRIGGERED   = 8'd8
  } rpt_type_e;

  // market data record types
  typedef enum logic [7:0] {
    MD_LEVEL_ADD      = 8'd1,
    MD_LEVEL_CHANGE   = 8'd2,
    MD_LEVEL_DELETE   = 8'd3,
    MD_TRADE          = 8'd4,
    MD_AUCTION        = 8'd5,
    MD_PHASE          = 8'd6,
    MD_SNAPSHOT_BEGIN = 8'd7,
    MD_SNAPSHOT_LEVEL = 8'd8,
    MD_SNAPSHOT_END   = 8'd9,
    MD_LEVEL_CHANGE_WIDE   = 8'd10,
    MD_SNAPSHOT_LEVEL_WIDE = 8'd11
  } md_type_e;

  // wire image of the 64-byte order message, byte 0 in bits [7:0]
  typedef struct packed {
    logic [63:0] reserved_hi;
    price_t trigger;
    time_ns_t timestamp;
    qty_t display;
    logic [7:0] reserved_mid;
    logic [7:0] scope;
    stp_group_t stp_group;
    handle_t handle;
    qty_t qty;
    price_t price;
    clord_t clord_id;
    instr_t instrument;
    part_t participant;
    logic [7:0] tif;
    logic [7:0] ord_type;
    logic [7:0] side;
    logic [7:0] msg_type;
  } order_wire_t;

  // parsed message, ingress to sequencer and beyond
  typedef struct packed {
    kind_e kind;
    reason_e reason;
    port_t port;
    msg_type_e msg_type;
    side_e side;
    ord_type_e ord_type;
    tif_e tif;
    part_t participant;
    instr_t instrument;
    clord_t clord_id;
    price_t price;
    price_t trigger;
    qty_t qty;
    qty_t display;
    handle_t handle;
    stp_group_t stp_group;
    logic [7:0] scope;
    admin_op_e admin_op;
    time_ns_t timestamp;
    time_ns_t arrival;
    port_t slot;
  } msg_t;

  // released by the sequencer
  typedef struct packed {
    msg_t msg;
    seq_t seq;
    logic late;
    time_ns_t release_time;
  } seq_msg_t;

  // after the handle allocator
  typedef struct packed {
    seq_msg_t sm;
    logic handle_valid;
    handle_t handle;
    cycle_t replay_cycle;
  } alloc_msg_t;

  // instrument table entry
  typedef struct packed {
    logic enable;
    phase_e phase;
    qty_t tick_size;
    qty_t lot_size;
    price_t ref_price;
    price_t ladder_base;
    pos_t base_index;
    pos_t ref_pos;
    logic [TICKS_W-1:0] band_ticks;
    qty_t max_qty;
    logic [TICKS_W-1:0] protect_ticks;
    qty_t min_alloc;
  } instr_entry_t;

  // participant table entry
  typedef struct packed {
    logic enable;
    stp_mode_e stp_mode;
    port_t home;
  } part_entry_t;

  // TBL_DATA words of an instrument entry, word 0 lowest
  typedef struct packed {
    qty_t min_alloc;
    logic [TICKS_W-1:0] protect_ticks;
    qty_t max_qty;
    logic [TICKS_W-1:0] band_ticks;
    price_t ref_price;
    qty_t lot_size;
    qty_t tick_size;
    logic [AXIL_DATA_W-5:0] reserved;
    phase_e phase;
    logic enable;
  } tbl_instr_data_t;

  // TBL_DATA words of a participant entry, word 0 lowest
  typedef struct packed {
    logic [TBL_DATA_W-AXIL_DATA_W-1:0] reserved_words;
    logic [AXIL_DATA_W-9:0] reserved;
    port_t home;
    logic spare;
    stp_mode_e stp_mode;
    logic enable;
  } tbl_part_data_t;

  // pre-trade to dispatcher
  typedef struct packed {
    kind_e kind;
    reason_e reason;
    seq_t seq;
    logic late;
    port_t port;
    msg_type_e msg_type;
    side_e side;
    ord_type_e ord_type;
    tif_e tif;
    part_t participant;
    instr_t instrument;
    clord_t clord_id;
    price_t price;
    price_t trigger;
    qty_t qty;
    qty_t display;
    logic handle_valid;
    handle_t handle;
    stp_group_t stp_group;
    logic [7:0] scope;
    admin_op_e admin_op;
    time_ns_t timestamp;
    time_ns_t release_time;
    cycle_t replay_cycle;
    phase_e phase;
    pos_t pos;
    pos_t cidx;
    pos_t trigger_pos;
    pos_t trigger_cidx;
    logic [TICKS_W-1:0] protect_ticks;
    qty_t min_alloc;
    stp_mode_e stp_mode;
    port_t home;
    logic [POS_W:0] ref_shift;
    state_hash_t hash_delta;
    price_t call_price;
  } core_msg_t;

  // state hash update from the core: two order images, or a delta worked out ahead for the
  // instrument, and a change of the last price. An order image is 48 bytes when its stop flag is
  // set, else 40 bytes with a nonzero display field and 32 bytes (ending at bit 255) without.
  typedef struct packed {
    instr_t instrument;
    logic old_valid;
    logic old_stop;
    ord_image_t old_image;
    logic new_valid;
    logic new_stop;
    ord_image_t new_image;
    logic direct;
    state_hash_t delta;
    price_t last_change;
  } hash_upd_t;

  // execution report, before the egress packs it into 48 bytes
  typedef struct packed {
    logic route_by_port;
    port_t port;
    rpt_type_e rpt_type;
    reason_e reason;
    side_e side;
    logic late;
    logic aggressor;
    logic priority_kept;
    logic done;
    part_t participant;
    instr_t instrument;
    seq_t seq;
    clord_t clord_id;
    handle_t handle;
    evidx_t event_index;
    price_t price;
    qty_t qty;
    qty_t leaves;
  } report_t;

  // market data record, before the transmitter adds its sequence number
  typedef struct packed {
    md_type_e md_type;
    side_e side;
    instr_t instrument;
    seq_t seq;
    price_t price;
    qty_t qty_a;
    qty_t qty_b;
    qty_t qty_c;
    qty_t qty_d;
    qty_t qty_e;
    qty_t qty_f;
  } md_event_t;

  // journal record, 512 bits, beat 0 in bits [255:0], and a third beat when the extended bit is set
  localparam int JNL_CYCLE_W = 48;
  localparam int JNL_CHECK_W = 16;
  localparam int JNL_MAX_BEATS = 3;
  localparam int JNL_MAX_BITS = JNL_DATA_W * JNL_MAX_BEATS;

  typedef struct packed {
    logic [JNL_CHECK_W-1:0] check;
    logic [7:0] admin_op;
    logic [7:0] scope;
    stp_group_t stp_group;
    logic [JNL_CYCLE_W-1:0] core_cycle;
    logic signed [31:0] release_delta;
    handle_t handle;
    qty_t qty;
    clord_t clord_id;
    price_t price;
    time_ns_t timestamp;
    seq_t seq;
    instr_t instrument;
    part_t participant;
    logic [7:0] reason;
    logic [3:0] reserved_b;
    logic [3:0] port;
    logic ord_type_hi;
    logic extended;
    logic handle_valid;
    logic late;
    logic [1:0] tif;
    logic ord_type_lo;
    logic side;
    logic [3:0] msg_type;
    logic [3:0] kind;
  } jnl_record_t;

  typedef struct packed {
    logic [JNL_DATA_W-QTY_W-PRICE_W-1:0] reserved;
    price_t trigger;
    qty_t display_qty;
  } jnl_extra_t;

  // execution report wire image, 48 bytes, byte 0 in bits [7:0]
  typedef struct packed {
    qty_t leaves;
    qty_t qty;
    price_t price;
    evidx_t event_index;
    handle_t handle;
    clord_t clord_id;
    seq_t seq;
    instr_t instrument;
    part_t participant;
    logic [3:0] reserved;
    logic done;
    logic priority_kept;
    logic aggressor;
    logic late;
    logic [7:0] side;
    logic [7:0] reason;
    logic [7:0] rpt_type;
  } report_wire_t;

  // market data wire image, up to three 128-bit beats, byte 0 in bits [7:0]
  typedef struct packed {
    qty_t word_f;
    qty_t word_e;
    qty_t word_d;
    qty_t word_c;
    qty_t word_b;
    qty_t word_a;
    price_t price;
    seq_t seq;
    mdseq_t md_seq;
    instr_t instrument;
    logic [7:0] side;
    logic [7:0] md_type;
  } md_wire_t;

  // the wide forms of a level change and a snapshot level carry the level quantity's high word
  function automatic int unsigned md_beats(md_type_e md_type);
    return (md_type == MD_TRADE || md_type == MD_AUCTION || md_type == MD_LEVEL_CHANGE_WIDE
            || md_type == MD_SNAPSHOT_LEVEL_WIDE) ? 3 : 2;
  endfunction

  // level totals and auction volumes sum up to 262,144 orders of 2^32 - 1 lots
  localparam int LEVEL_QTY_W = QTY_W + 18;
  localparam int VOL_W = LEVEL_QTY_W;

  typedef logic [LEVEL_QTY_W-1:0] level_qty_t;
  typedef logic [VOL_W-1:0] vol_t;

  // one occupied position of the crossed range, both sides' level quantities
  typedef struct packed {
    pos_t pos;
    price_t price;
    level_qty_t buy_qty;
    level_qty_t sell_qty;
    logic last;
  } auc_level_t;

  // auction price and what trades there
  typedef struct packed {
    pos_t pos;
    price_t price;
    vol_t volume;
    vol_t imbalance;
    side_e surplus;
  } auc_result_t;

  // handle layout: index in the low bits, low bits of the allocating sequence number above
  function automatic handle_t make_handle(int unsigned index_bits, handle_t index,
                                          handle_t seq_low);
    handle_t index_mask;
    index_mask = (handle_t'(1) << index_bits) - handle_t'(1);
    return (seq_low << index_bits) | (index & index_mask);
  endfunction

  // instrument image of the state hash, without the limits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic image_t instr_image(instr_entry_t entry, instr_t instrument);
    image_t image;
    image = '0;
    image[0] = entry.enable;
    image[3:1] = entry.phase;
    image[31:16] = instrument;
    image[44:32] = entry.base_index;
    image[60:48] = entry.ref_pos;
    image[127:64] = entry.ref_price;
    image[191:128] = entry.ladder_base;
    image[223:192] = entry.tick_size;
    image[255:224] = entry.lot_size;
    return image;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
