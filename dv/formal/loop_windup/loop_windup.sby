# Bounded model check to depth 32. The harness steps the filter through its
# own 28 steps of a service in the engine's order. A service loads every
# register it uses, from the channel state or a gain product, before it uses
# it, so a service that starts in the first clock covers every service.
[options]
mode bmc
depth 32

[engines]
abc bmc3

[script]
read_slang --top loop_windup_tb -I . loop_windup_tb.sv mw_loop_filter.v
prep -top loop_windup_tb

[files]
loop_windup_tb.sv
../../../rtl/mw_loop_filter.v
../../../rtl/mw_defs.vh
