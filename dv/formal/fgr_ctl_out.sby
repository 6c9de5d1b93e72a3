[tasks]
order

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D FORMAL fgr_pkg.sv fgr_regs_pkg.sv fgr_ram_2p.sv fgr_ctl_out.sv fgr_ctl_out_fv.sv --top fgr_ctl_out_fv
prep -top fgr_ctl_out_fv

[files]
../../rtl/pkg/fgr_pkg.sv
../../rtl/pkg/fgr_regs_pkg.sv
../../rtl/lib/fgr_ram_2p.sv
../../rtl/ctl/fgr_ctl_out.sv
fgr_ctl_out_fv.sv
