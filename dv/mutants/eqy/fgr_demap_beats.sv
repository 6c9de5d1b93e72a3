// Demapper as seen by its consumer, with the beat payload taken only under o_llr_vld.
module fgr_demap_beats
  import fgr_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_dt_vld,
    input  fgr_dtone_t              i_dt,
    output logic                    o_llr_vld,
    output fgr_llr_t                o_llr,
    output logic                    o_evm_vld,
    output logic       [SLOT_W-1:0] o_evm_slot,
    output logic       [      15:0] o_evm
);

  fgr_llr_t llr;

  fgr_demap u_demap (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_dt_vld  (i_dt_vld),
      .i_dt      (i_dt),
      .o_llr_vld (o_llr_vld),
      .o_llr     (llr),
      .o_evm_vld (o_evm_vld),
      .o_evm_slot(o_evm_slot),
      .o_evm     (o_evm)
  );

  assign o_llr = o_llr_vld ? llr : '0;

endmodule
