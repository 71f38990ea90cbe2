+incdir+rtl
rtl/mw_div_iter.v
rtl/mw_cn0_table.v
rtl/mw_loop_cordic.v
rtl/mw_loop_mul.v
rtl/mw_loop_seq.v
rtl/mw_loop_record.v
rtl/mw_loop_engine.v
rtl/chk/mw_loop_engine_chk.sv
dv/tb/loop/tb_loop.sv
