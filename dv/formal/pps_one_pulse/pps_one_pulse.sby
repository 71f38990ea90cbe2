[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I. --top pps_one_pulse mw_pps.v pps_one_pulse.sv
prep -top pps_one_pulse

[files]
../../../rtl/mw_defs.vh
../../../rtl/mw_pps.v
pps_one_pulse.sv
