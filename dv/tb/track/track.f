+incdir+rtl
rtl/mw_ram_2p.v
rtl/mw_track_arbiter.v
rtl/mw_track_lead.v
rtl/mw_track_channel.v
rtl/mw_track_bank.v
dv/macros/RM_IHPSG13_2P_512x32_c2_bm_bist.v
dv/macros/mw_sram_2p_model.v
rtl/chk/mw_track_channel_chk.sv
rtl/chk/mw_track_bank_chk.sv
dv/c/mw_chan_model.c
dv/tb/track/tb_track.sv
