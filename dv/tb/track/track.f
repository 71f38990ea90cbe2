+incdir+rtl
rtl/mw_ram_2p.v
dv/macros/RM_IHPSG13_2P_512x32_c2_bm_bist.v
rtl/mw_track_bank.v
dv/tb/track/tb_track.sv
