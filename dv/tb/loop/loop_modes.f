+incdir+rtl
+incdir+dv/tb/loop
rtl/mw_ram_2p.v
rtl/mw_div_iter.v
rtl/mw_cn0_table.v
rtl/mw_loop_cordic.v
rtl/mw_loop_mul.v
rtl/mw_loop_seq.v
rtl/mw_loop_bitsync.v
rtl/mw_loop_cn0.v
rtl/mw_loop_disc.v
rtl/mw_loop_filter.v
rtl/mw_loop_lock.v
rtl/mw_loop_record.v
rtl/mw_loop_engine.v
rtl/chk/mw_loop_engine_chk.sv
rtl/chk/mw_loop_filter_chk.sv
rtl/chk/mw_loop_lock_chk.sv
dv/macros/RM_IHPSG13_2P_256x32_c2_bm_bist.v
dv/macros/RM_IHPSG13_2P_512x32_c2_bm_bist.v
dv/macros/mw_sram_2p_model.v
dv/macros/RM_IHPSG13_1P_1024x64_c2_bm_bist.v
dv/c/mw_chan_model.c
dv/tb/loop/tb_loop_modes.sv
