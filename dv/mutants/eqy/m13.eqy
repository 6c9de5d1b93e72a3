# wr_err default: every branch of the decode below it assigns wr_err again
[gold]
read_slang @GOLD@/rtl/pkg/fgr_pkg.sv @GOLD@/rtl/pkg/fgr_regs_pkg.sv @GOLD@/rtl/ctl/fgr_ctl_regs.sv --top fgr_ctl_regs -D SYNTHESIS
prep -top fgr_ctl_regs

[gate]
read_slang @GATE@/rtl/pkg/fgr_pkg.sv @GATE@/rtl/pkg/fgr_regs_pkg.sv @GATE@/rtl/ctl/fgr_ctl_regs.sv --top fgr_ctl_regs -D SYNTHESIS
prep -top fgr_ctl_regs

[strategy sat]
use sat
depth 5
