interface lme_sys_if (
    input logic clk
);
  logic rst_n;
  logic [63:0] time_ns;
  longint unsigned cycle;
endinterface

interface lme_gw_if (
    input logic clk
);
  logic rx_valid;
  logic rx_ready;
  logic [63:0] rx_data;
  logic rx_last;
  logic link_up;
  logic tx_valid;
  logic tx_ready;
  logic [63:0] tx_data;
  logic tx_last;
endinterface

interface lme_stream_if #(
    parameter int WIDTH = 128
) (
    input logic clk
);
  logic valid;
  logic ready;
  logic [WIDTH-1:0] data;
  logic last;
endinterface

interface lme_axil_if (
    input logic clk
);
  logic awvalid;
  logic awready;
  logic [15:0] awaddr;
  logic wvalid;
  logic wready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [15:0] araddr;
  logic rvalid;
  logic rready;
  logic [31:0] rdata;
  logic [1:0] rresp;
endinterface
