+incdir+rtl
rtl/mw_timebase_mul.v
rtl/mw_timebase.v
rtl/mw_pps.v
rtl/mw_dac_spi.v
dv/tb/timing/tb_timing.sv
