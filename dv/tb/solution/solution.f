+incdir+rtl
rtl/mw_ram_1p.v
rtl/mw_ram_2p.v
dv/macros/RM_IHPSG13_1P_1024x64_c2_bm_bist.v
dv/macros/RM_IHPSG13_2P_512x32_c2_bm_bist.v
dv/macros/RM_IHPSG13_2P_256x32_c2_bm_bist.v
dv/macros/mw_sram_2p_model.v
rtl/mw_div_iter.v
rtl/mw_sol_alu.v
rtl/mw_sol_keep.v
rtl/mw_sol_math.v
rtl/mw_sol_median.v
rtl/mw_sol_offset.v
rtl/mw_sol_pred.v
rtl/mw_sol_step.v
rtl/mw_sol_store.v
rtl/mw_sol_wmean.v
rtl/mw_time_solution.v
rtl/chk/mw_div_iter_chk.sv
rtl/chk/mw_time_solution_chk.sv
dv/tb/solution/tb_solution.sv
