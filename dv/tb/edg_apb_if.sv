interface edg_apb_if (
    input logic clk
);
  import edg_pkg::*;

  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [  APB_ADDR_W-1:0] paddr;
  logic [  APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [             2:0] pprot;
  logic [  APB_DATA_W-1:0] prdata;
  logic                    pready;
  logic                    pslverr;
endinterface
