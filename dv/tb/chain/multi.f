+incdir+rtl
+incdir+dv/tb/chain
-f rtl/mw_gpsdo.f
-f rtl/chk/mw_chk.f
dv/macros/RM_IHPSG13_1P_1024x64_c2_bm_bist.v
dv/macros/RM_IHPSG13_2P_512x32_c2_bm_bist.v
dv/macros/RM_IHPSG13_2P_256x32_c2_bm_bist.v
dv/macros/mw_sram_2p_model.v
dv/c/mw_chan_model.c
dv/c/mw_chain_signal.c
dv/c/mw_chain_target.c
dv/c/mw_multi_signal.c
dv/c/mw_disc_model.c
dv/tb/top/apb_master.sv
dv/tb/chain/tb_multi.sv
