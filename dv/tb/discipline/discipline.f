+incdir+rtl
rtl/mw_div_iter.v
rtl/mw_sol_alu.v
rtl/mw_disc_aid.v
rtl/mw_disc_limits.v
rtl/mw_disc_loop.v
rtl/mw_disc_math.v
rtl/mw_disc_meas.v
rtl/mw_disc_ref.v
rtl/mw_disc_shadow.v
rtl/mw_disc_step.v
rtl/mw_disc_trans.v
rtl/mw_discipline.v
rtl/chk/mw_div_iter_chk.sv
rtl/chk/mw_discipline_chk.sv
dv/tb/discipline/tb_discipline.sv
