+define+FGR_SRAM_MACROS
rtl/lib/sram/RM_IHPSG13_1P_1024x16_c2_bm_bist.sv
rtl/lib/sram/RM_IHPSG13_1P_1024x32_c2_bm_bist.sv
rtl/lib/sram/RM_IHPSG13_1P_1024x64_c2_bm_bist.sv
rtl/lib/sram/RM_IHPSG13_1P_2048x64_c2_bm_bist.sv
rtl/lib/sram/RM_IHPSG13_1P_256x16_c2_bm_bist.sv
rtl/lib/sram/RM_IHPSG13_1P_256x32_c2_bm_bist.sv
rtl/lib/sram/RM_IHPSG13_1P_256x64_c2_bm_bist.sv
rtl/lib/sram/RM_IHPSG13_1P_4096x16_c3_bm_bist.sv
rtl/lib/sram/RM_IHPSG13_1P_512x16_c2_bm_bist.sv
rtl/lib/sram/RM_IHPSG13_1P_512x32_c2_bm_bist.sv
rtl/lib/sram/RM_IHPSG13_1P_512x64_c2_bm_bist.sv
rtl/lib/sram/RM_IHPSG13_2P_1024x16_c2_bm_bist.sv
rtl/lib/sram/RM_IHPSG13_2P_1024x32_c2_bm_bist.sv
rtl/lib/sram/RM_IHPSG13_2P_256x16_c2_bm_bist.sv
rtl/lib/sram/RM_IHPSG13_2P_256x32_c2_bm_bist.sv
rtl/lib/sram/RM_IHPSG13_2P_512x16_c2_bm_bist.sv
rtl/lib/sram/RM_IHPSG13_2P_512x32_c2_bm_bist.sv
rtl/lib/sram/fgr_sram_1p_core.sv
rtl/lib/sram/fgr_sram_2p_core.sv
rtl/lib/fgr_ram_1p.sv
rtl/lib/fgr_ram_2p.sv
dv/unit/ram/ram_bench.sv
dv/unit/ram/tb_ram.sv
