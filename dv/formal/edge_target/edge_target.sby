[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -I. --top edge_target mw_timebase.v mw_timebase_count.v mw_timebase_sched.v mw_timebase_target.v mw_pps.v edge_target.sv
prep -top edge_target

[files]
../../../rtl/mw_defs.vh
../../../rtl/mw_timebase.v
../../../rtl/mw_timebase_count.v
../../../rtl/mw_timebase_sched.v
../../../rtl/mw_timebase_target.v
../../../rtl/mw_pps.v
edge_target.sv
