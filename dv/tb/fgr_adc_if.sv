interface fgr_adc_if (
  input logic clk
);
  logic [3:0]       stb;
  logic [3:0][11:0] adc_i;
  logic [3:0][11:0] adc_q;
  logic [3:0][6:0]  agc_gain;
  logic             agc_hold;
endinterface
