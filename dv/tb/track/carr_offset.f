+incdir+rtl
+incdir+dv/tb/track
rtl/mw_track_channel.v
rtl/chk/mw_track_channel_chk.sv
dv/tb/track/tb_carr_offset.sv
