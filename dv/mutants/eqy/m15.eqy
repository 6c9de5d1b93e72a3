# s1_last_r reset value: the flag only reaches o_llr.last in a clock with o_llr_vld low and
# burst_end under s2_vld_r, so the demapper is compared through fgr_demap_beats, which passes
# the beat payload only under o_llr_vld, the stream convention of every consumer
[gold]
read_slang @GOLD@/rtl/pkg/fgr_pkg.sv @GOLD@/rtl/lib/fgr_div_iter.sv @GOLD@/rtl/demap/fgr_demap_pkg.sv @GOLD@/rtl/demap/fgr_demap_slice.sv @GOLD@/rtl/demap/fgr_demap.sv @GOLD@/dv/mutants/eqy/fgr_demap_beats.sv --top fgr_demap_beats -D SYNTHESIS
prep -flatten -top fgr_demap_beats

[gate]
read_slang @GATE@/rtl/pkg/fgr_pkg.sv @GATE@/rtl/lib/fgr_div_iter.sv @GATE@/rtl/demap/fgr_demap_pkg.sv @GATE@/rtl/demap/fgr_demap_slice.sv @GATE@/rtl/demap/fgr_demap.sv @GATE@/dv/mutants/eqy/fgr_demap_beats.sv --top fgr_demap_beats -D SYNTHESIS
prep -flatten -top fgr_demap_beats

[match fgr_demap_beats]
gold-nomatch u_demap.s1_last_r
gold-nomatch u_demap.s2_last_r
gold-nomatch u_demap.o_llr
gold-nomatch llr
gold-nomatch u_demap.s1_vld_r
gold-nomatch u_demap.s2_vld_r
gold-nomatch u_demap.o_llr_vld
gold-nomatch u_demap.burst_end

[collect fgr_demap_beats]
group o_llr*

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
