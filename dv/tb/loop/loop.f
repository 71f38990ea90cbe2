+incdir+rtl
rtl/mw_loop_engine.v
dv/tb/loop/tb_loop.sv
