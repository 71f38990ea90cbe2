# Channel and generation properties of the engine with three channels,
# unbounded by property-directed reachability (no depth). Paths are relative to this folder,
# where the proofs are run.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top loop_update_tb loop_update_tb.sv mw_div_iter.v mw_ram_2p.v mw_cn0_table.v mw_loop_mul.v mw_loop_cordic.v mw_loop_record.v mw_loop_bitsync.v mw_loop_cn0.v mw_loop_disc.v mw_loop_filter.v mw_loop_lock.v mw_loop_seq.v mw_loop_engine.v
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
../../../rtl/mw_loop_bitsync.v
../../../rtl/mw_loop_cn0.v
../../../rtl/mw_loop_disc.v
../../../rtl/mw_loop_filter.v
../../../rtl/mw_loop_lock.v
../../../rtl/mw_loop_seq.v
../../../rtl/mw_loop_engine.v
