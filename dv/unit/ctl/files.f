rtl/lib/fgr_ram_2p.sv
rtl/ctl/fgr_ctl_tables.sv
rtl/ctl/fgr_ctl_regs.sv
rtl/ctl/fgr_ctl_loss.sv
rtl/ctl/fgr_ctl_slot.sv
rtl/ctl/fgr_ctl_seq.sv
rtl/ctl/fgr_ctl_out.sv
rtl/ctl/fgr_ctl.sv
