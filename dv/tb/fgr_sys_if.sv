interface fgr_sys_if (
  input logic clk
);
  logic   rst_n;
  logic   irq;
  longint cycle;
endinterface
