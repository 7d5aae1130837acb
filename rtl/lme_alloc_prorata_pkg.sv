package lme_alloc_prorata_pkg;

  import lme_pkg::*;

  // order indexes are sized for the largest build, a unit uses the low bits
  localparam int ALLOC_ORDER_W = 18;
  localparam int ALLOC_COUNT_W = ALLOC_ORDER_W + 1;

  // one level to divide among its orders, with its exact shown aggregate
  typedef struct packed {
    logic [ALLOC_ORDER_W-1:0] head;
    logic [ALLOC_COUNT_W-1:0] count;
    logic top;
    level_qty_t shown;
    qty_t qty;
    stp_group_t group;
    stp_mode_e mode;
    qty_t min_alloc;
  } alloc_req_t;

  // place of an order in the allocation
  typedef enum logic [1:0] {
    KIND_OTHER,
    KIND_TOP,
    KIND_GROUP
  } alloc_kind_e;

  // allocation of one resting order, or the aggressor's self-trade cancel. valid is the top
  // field, so a queue that keeps its own valid stores the rest. leaves is the shown quantity
  // left after the fill.
  typedef struct packed {
    logic valid;
    logic rest_valid;
    logic [ALLOC_ORDER_W-1:0] index;
    qty_t fill;
    qty_t leaves;
    logic rest_cancel;
    logic agg_cancel;
    logic prev_valid;
    logic [ALLOC_ORDER_W-1:0] prev;
    logic next_valid;
    logic [ALLOC_ORDER_W-1:0] next;
    logic level_end;
  } alloc_entry_t;

  // fill of an order below the top for one value of its share. rest_short is rest < room,
  // where room is the shown quantity less the share.
  typedef struct packed {
    logic rest_short;
    qty_t fill;
    logic fill_nonzero;
    qty_t leaves;
    qty_t rest;
    qty_t qty_rem;
    logic qty_empty;
  } alloc_fill_t;

endpackage
