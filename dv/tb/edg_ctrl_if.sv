interface edg_ctrl_if (
    input logic clk
);
  logic rst_n;
  logic irq;
endinterface
