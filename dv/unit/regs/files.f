dv/unit/regs/fgr_regs_dpi.c
