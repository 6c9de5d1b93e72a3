[tasks]
front
front_large
bound
bound_large
cover

[options]
~cover: mode prove
front: depth 4
front_large: depth 4
bound: depth 6
bound_large: depth 6
cover: mode cover
cover: depth 20

[engines]
smtbmc yices

[script]
front: read_slang -D FORMAL -GNUM_CHAINS=1 fgr_pkg.sv fgr_regs_pkg.sv fgr_ctl_seq.sv fgr_ctl_slot.sv fgr_ctl_loss.sv --top fgr_ctl_seq
front_large: read_slang -D FORMAL -GNUM_CHAINS=4 fgr_pkg.sv fgr_regs_pkg.sv fgr_ctl_seq.sv fgr_ctl_slot.sv fgr_ctl_loss.sv --top fgr_ctl_seq
bound: read_slang -D FORMAL -D FGR_FV_BOUND=1 -GNUM_CHAINS=1 fgr_pkg.sv fgr_regs_pkg.sv fgr_ctl_seq.sv fgr_ctl_slot.sv fgr_ctl_loss.sv --top fgr_ctl_seq
cover: read_slang -D FORMAL -D FGR_FV_BOUND=1 -GNUM_CHAINS=1 fgr_pkg.sv fgr_regs_pkg.sv fgr_ctl_seq.sv fgr_ctl_slot.sv fgr_ctl_loss.sv --top fgr_ctl_seq
bound_large: read_slang -D FORMAL -D FGR_FV_BOUND=1 -GNUM_CHAINS=4 fgr_pkg.sv fgr_regs_pkg.sv fgr_ctl_seq.sv fgr_ctl_slot.sv fgr_ctl_loss.sv --top fgr_ctl_seq
prep -top fgr_ctl_seq

[files]
../../rtl/pkg/fgr_pkg.sv
../../rtl/pkg/fgr_regs_pkg.sv
../../rtl/ctl/fgr_ctl_seq.sv
../../rtl/ctl/fgr_ctl_slot.sv
../../rtl/ctl/fgr_ctl_loss.sv
