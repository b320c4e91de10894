rtl/common/ks_pkg.sv
rtl/common/ks_ram_pkg.sv
rtl/common/ks_reset_sync.sv
rtl/common/ks_clock_gate.sv
rtl/common/ks_fifo.sv
rtl/common/ks_ram_rows.sv
rtl/common/ks_ram_1p_macro.sv
rtl/common/ks_ram_2p_macro.sv
rtl/common/ks_ram_1p.sv
rtl/common/ks_ram_2p.sv
rtl/common/ks_cordic.sv
rtl/common/ks_recip.sv
rtl/common/ks_sram_models/ks_sram_1p_model.sv
rtl/common/ks_sram_models/ks_sram_2p_model.sv
rtl/common/ks_sram_models/RM_IHPSG13_1P_1024x16_c2_bm_bist.sv
rtl/common/ks_sram_models/RM_IHPSG13_1P_1024x32_c2_bm_bist.sv
rtl/common/ks_sram_models/RM_IHPSG13_1P_1024x64_c2_bm_bist.sv
rtl/common/ks_sram_models/RM_IHPSG13_1P_1024x8_c2_bm_bist.sv
rtl/common/ks_sram_models/RM_IHPSG13_1P_2048x64_c2_bm_bist.sv
rtl/common/ks_sram_models/RM_IHPSG13_1P_256x16_c2_bm_bist.sv
rtl/common/ks_sram_models/RM_IHPSG13_1P_256x32_c2_bm_bist.sv
rtl/common/ks_sram_models/RM_IHPSG13_1P_256x48_c2_bm_bist.sv
rtl/common/ks_sram_models/RM_IHPSG13_1P_256x64_c2_bm_bist.sv
rtl/common/ks_sram_models/RM_IHPSG13_1P_256x8_c3_bm_bist.sv
rtl/common/ks_sram_models/RM_IHPSG13_1P_4096x16_c3_bm_bist.sv
rtl/common/ks_sram_models/RM_IHPSG13_1P_4096x8_c3_bm_bist.sv
rtl/common/ks_sram_models/RM_IHPSG13_1P_512x16_c2_bm_bist.sv
rtl/common/ks_sram_models/RM_IHPSG13_1P_512x32_c2_bm_bist.sv
rtl/common/ks_sram_models/RM_IHPSG13_1P_512x64_c2_bm_bist.sv
rtl/common/ks_sram_models/RM_IHPSG13_1P_512x8_c3_bm_bist.sv
rtl/common/ks_sram_models/RM_IHPSG13_1P_64x64_c2_bm_bist.sv
rtl/common/ks_sram_models/RM_IHPSG13_1P_8192x32_c4.sv
rtl/common/ks_sram_models/RM_IHPSG13_2P_1024x16_c2_bm_bist.sv
rtl/common/ks_sram_models/RM_IHPSG13_2P_1024x32_c2_bm_bist.sv
rtl/common/ks_sram_models/RM_IHPSG13_2P_256x16_c2_bm_bist.sv
rtl/common/ks_sram_models/RM_IHPSG13_2P_256x32_c2_bm_bist.sv
rtl/common/ks_sram_models/RM_IHPSG13_2P_256x8_c2_bm_bist.sv
rtl/common/ks_sram_models/RM_IHPSG13_2P_512x16_c2_bm_bist.sv
rtl/common/ks_sram_models/RM_IHPSG13_2P_512x32_c2_bm_bist.sv
rtl/common/ks_sram_models/RM_IHPSG13_2P_512x8_c2_bm_bist.sv
rtl/common/ks_sram_models/RM_IHPSG13_2P_64x22_c2.sv
rtl/common/ks_sram_models/RM_IHPSG13_2P_64x32_c2.sv
