# t1_clip_r reset value: t1_clip_r is loaded in every clock that sets t1_vld_r, and read only
# under t1_vld_r, so both registers are left unmatched and the t2_clip_r partition is proved
# by induction
[gold]
read_slang @GOLD@/rtl/pkg/fgr_pkg.sv @GOLD@/rtl/pkg/fgr_regs_pkg.sv @GOLD@/rtl/det/fgr_det.sv --top fgr_det -D SYNTHESIS
prep -top fgr_det

[gate]
read_slang @GATE@/rtl/pkg/fgr_pkg.sv @GATE@/rtl/pkg/fgr_regs_pkg.sv @GATE@/rtl/det/fgr_det.sv --top fgr_det -D SYNTHESIS
prep -top fgr_det

[match fgr_det]
gold-nomatch t1_clip_r
gold-nomatch t1_vld_r

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 4
engine smtbmc bitwuzla
