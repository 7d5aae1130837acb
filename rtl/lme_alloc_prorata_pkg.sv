package lme_alloc_prorata_pkg;

  import lme_pkg::*;

  // order indexes are sized for the largest build, a unit uses the low bits
  localparam int ALLOC_ORDER_W = 18;
  localparam int ALLOC_COUNT_W = ALLOC_ORDER_W + 1;

  // one level to divide among its orders
  typedef struct packed {
    logic [ALLOC_ORDER_W-1:0] head;
    logic [ALLOC_COUNT_W-1:0] count;
    logic top;
    qty_t qty;
    stp_group_t group;
    stp_mode_e mode;
    qty_t min_alloc;
  } alloc_req_t;

endpackage
