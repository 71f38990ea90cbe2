+incdir+rtl
rtl/mw_div_iter.v
rtl/mw_sol_alu.v
rtl/mw_disc_aid.v
rtl/mw_discipline.v
dv/tb/discipline/tb_discipline.sv
