# Unbounded proof by k-induction: the base case and the induction step both
# run to the depth below.
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang --top no_windup_tb -I . no_windup_tb.sv mw_discipline.v mw_disc_aid.v mw_disc_limits.v mw_disc_loop.v mw_disc_math.v mw_disc_meas.v mw_disc_ref.v mw_disc_shadow.v mw_disc_step.v mw_disc_trans.v mw_sol_alu.v mw_div_iter.v
prep -top no_windup_tb

[files]
no_windup_tb.sv
../../../rtl/mw_discipline.v
../../../rtl/mw_disc_aid.v
../../../rtl/mw_disc_limits.v
../../../rtl/mw_disc_loop.v
../../../rtl/mw_disc_math.v
../../../rtl/mw_disc_meas.v
../../../rtl/mw_disc_ref.v
../../../rtl/mw_disc_shadow.v
../../../rtl/mw_disc_step.v
../../../rtl/mw_disc_trans.v
../../../rtl/mw_sol_alu.v
../../../rtl/mw_div_iter.v
../../../rtl/mw_defs.vh
