[tasks]
front

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -GNUM_CHAINS=1 fgr_pkg.sv fgr_regs_pkg.sv fgr_ctl_seq.sv fgr_ctl_slot.sv fgr_ctl_loss.sv --top fgr_ctl_seq
prep -top fgr_ctl_seq

[files]
../../rtl/pkg/fgr_pkg.sv
../../rtl/pkg/fgr_regs_pkg.sv
../../rtl/ctl/fgr_ctl_seq.sv
../../rtl/ctl/fgr_ctl_slot.sv
../../rtl/ctl/fgr_ctl_loss.sv
