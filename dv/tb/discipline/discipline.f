+incdir+rtl
rtl/mw_div_iter.v
rtl/mw_discipline.v
dv/tb/discipline/tb_discipline.sv
