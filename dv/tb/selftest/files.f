+incdir+.
rtl/pkg/fgr_pkg.sv
rtl/pkg/fgr_regs_pkg.sv
dv/tb/fgr_tb_util.svh
dv/tb/fgr_burst.svh
dv/tb/fgr_tx.svh
dv/tb/fgr_scene.svh
dv/tb/fgr_axis_if.sv
dv/tb/fgr_axis_sink.svh
dv/tb/fgr_scoreboard.svh
dv/tb/fgr_model_cordic.svh
dv/tb/fgr_model_fe.svh
dv/tb/model_be/fgr_model_be.svh
dv/tb/fgr_model.svh
dv/tb/selftest/tb_selftest.sv
