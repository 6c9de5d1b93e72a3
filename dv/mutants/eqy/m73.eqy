# floor clamp on a tie: a floor already at FLOOR_MIN is set to FLOOR_MIN again
[gold]
read_slang @GOLD@/rtl/pkg/fgr_pkg.sv @GOLD@/rtl/pkg/fgr_regs_pkg.sv @GOLD@/rtl/det/fgr_det.sv --top fgr_det -D SYNTHESIS
prep -top fgr_det

[gate]
read_slang @GATE@/rtl/pkg/fgr_pkg.sv @GATE@/rtl/pkg/fgr_regs_pkg.sv @GATE@/rtl/det/fgr_det.sv --top fgr_det -D SYNTHESIS
prep -top fgr_det

[strategy sat]
use sat
depth 5
