# identity: the channel and generation properties, unbounded by
# property-directed reachability.
# timing: the 400-clock service bound, unbounded by k-induction; the base
# case and the induction step both run to the depth below.

[tasks]
identity
timing

[options]
mode prove
timing: depth 4

[engines]
identity: abc pdr
timing: smtbmc bitwuzla

[script]
identity: read_slang --top loop_update_tb loop_update_tb.sv mw_div_iter.v mw_ram_2p.v mw_cn0_table.v mw_loop_mul.v mw_loop_cordic.v mw_loop_record.v mw_loop_seq.v mw_loop_engine.v
timing: read_slang -D LOOP_UPDATE_TIMING --top loop_update_tb loop_update_tb.sv mw_div_iter.v mw_ram_2p.v mw_cn0_table.v mw_loop_mul.v mw_loop_cordic.v mw_loop_record.v mw_loop_seq.v mw_loop_engine.v
prep -top loop_update_tb

[files]
loop_update_tb.sv
../../../rtl/mw_defs.vh
../../../rtl/mw_div_iter.v
../../../rtl/mw_ram_2p.v
../../../rtl/mw_cn0_table.v
../../../rtl/mw_loop_mul.v
../../../rtl/mw_loop_cordic.v
../../../rtl/mw_loop_record.v
../../../rtl/mw_loop_seq.v
../../../rtl/mw_loop_engine.v
