// Hard decision of one equalized tone, as used by the EVM and by the equalizer's LMS.
module fgr_demap_slice
  import fgr_pkg::*;
  import fgr_demap_pkg::*;
(
    input  fgr_cplx_t             i_x,
    input  fgr_mod_e              i_mod,
    output logic signed [X_W:0]   o_re,
    output logic signed [X_W:0]   o_im
);

  metric_t [AXIS_BITS-1:0] metric_re;
  metric_t [AXIS_BITS-1:0] metric_im;
  int                      bits_axis;
  int                      mod_index;

  assign mod_index = (i_mod > MOD_QAM256) ? int'(MOD_QAM256) : int'(i_mod);
  assign bits_axis = axis_bits(fgr_mod_e'(mod_index));
  assign metric_re = axis_metrics(i_x.re, bits_axis, mod_index);
  assign metric_im = axis_metrics(i_x.im, bits_axis, mod_index);
  assign o_re = sliced(metric_re, bits_axis, mod_index);
  assign o_im = (mod_index == int'(MOD_BPSK)) ? '0 : sliced(metric_im, bits_axis, mod_index);

endmodule
