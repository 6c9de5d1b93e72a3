[tasks]
stream
order

[options]
mode prove
order: depth 6

[engines]
stream: abc pdr
order: smtbmc yices

[script]
stream: read_slang -D FORMAL fgr_pkg.sv fgr_regs_pkg.sv fgr_ram_2p.sv fgr_ctl_out.sv fgr_ctl_out_fv.sv --top fgr_ctl_out_fv
order: read_slang -D FORMAL -D FGR_FV_ORDER fgr_pkg.sv fgr_regs_pkg.sv fgr_ram_2p.sv fgr_ctl_out.sv fgr_ctl_out_fv.sv --top fgr_ctl_out_fv
prep -top fgr_ctl_out_fv
order: chformal -assert -remove fgr_ctl_out_fv/u_out.f_record_drains
stream: chformal -assert -remove fgr_ctl_out_fv/u_out.f_* fgr_ctl_out_fv/u_out.f_record_drains %d

[files]
../../rtl/pkg/fgr_pkg.sv
../../rtl/pkg/fgr_regs_pkg.sv
../../rtl/lib/fgr_ram_2p.sv
../../rtl/ctl/fgr_ctl_out.sv
fgr_ctl_out_fv.sv
