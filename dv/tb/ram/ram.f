rtl/mw_ram_1p.v
rtl/mw_ram_2p.v
dv/macros/RM_IHPSG13_1P_1024x64_c2_bm_bist.v
dv/macros/RM_IHPSG13_2P_512x32_c2_bm_bist.v
dv/macros/RM_IHPSG13_2P_256x32_c2_bm_bist.v
dv/macros/mw_sram_2p_model.v
dv/tb/ram/ram_1p_check.sv
dv/tb/ram/ram_2p_check.sv
dv/tb/ram/tb_ram.sv
