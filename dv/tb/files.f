+incdir+.
dv/tb/fgr_sys_if.sv
dv/tb/fgr_apb_if.sv
dv/tb/fgr_adc_if.sv
dv/tb/fgr_axis_if.sv
dv/tb/fgr_tb_util.svh
dv/tb/fgr_burst.svh
dv/tb/fgr_tx.svh
dv/tb/fgr_scene.svh
dv/tb/fgr_apb_drv.svh
dv/tb/fgr_adc_drv.svh
dv/tb/fgr_axis_sink.svh
dv/tb/fgr_scoreboard.svh
dv/tb/fgr_fw.svh
dv/tb/fgr_model_cordic.svh
dv/tb/fgr_model_fe.svh
dv/tb/model_be/fgr_model_be.svh
dv/tb/fgr_model.svh
dv/tb/fgr_cov.svh
dv/tb/fgr_env.svh
dv/tb/tb_top.sv
