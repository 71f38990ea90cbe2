# Unbounded proof by k-induction: the base case and the induction step both
# run to the depth below.
[options]
mode prove
depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang --top nco_integral_tb nco_integral_tb.sv mw_track_channel.v
prep -top nco_integral_tb

[files]
nco_integral_tb.sv
../../../rtl/mw_track_channel.v
../../../rtl/mw_defs.vh
../../../rtl/mw_carr_offset.vh
