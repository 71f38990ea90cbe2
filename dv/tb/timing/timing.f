+incdir+rtl
rtl/mw_timebase_count.v
rtl/mw_timebase_sched.v
rtl/mw_timebase_target.v
rtl/mw_timebase.v
rtl/mw_pps.v
rtl/mw_dac_spi.v
rtl/chk/mw_timebase_chk.sv
rtl/chk/mw_pps_chk.sv
rtl/chk/mw_dac_spi_chk.sv
dv/tb/timing/tb_timing.sv
