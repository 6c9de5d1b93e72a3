rtl/lib/fgr_cordic_pre.sv
rtl/lib/fgr_cordic_post.sv
rtl/lib/fgr_cordic.sv
rtl/lib/fgr_cordic_iter.sv
rtl/lib/fgr_ram_1p.sv
rtl/lib/fgr_ram_2p.sv
rtl/cfo/fgr_cfo_bins.sv
rtl/cfo/fgr_cfo.sv
rtl/sync/fgr_sync_xcorr.sv
rtl/sync/fgr_sync_cpc.sv
rtl/sync/fgr_sync_lead.sv
rtl/sync/fgr_sync.sv
