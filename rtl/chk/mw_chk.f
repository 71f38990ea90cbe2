+incdir+rtl
rtl/chk/mw_dac_spi_chk.sv
rtl/chk/mw_discipline_chk.sv
rtl/chk/mw_div_iter_chk.sv
rtl/chk/mw_dump_fifo_chk.sv
rtl/chk/mw_loop_engine_chk.sv
rtl/chk/mw_loop_filter_chk.sv
rtl/chk/mw_loop_lock_chk.sv
rtl/chk/mw_pps_chk.sv
rtl/chk/mw_regs_chk.sv
rtl/chk/mw_time_solution_chk.sv
rtl/chk/mw_timebase_chk.sv
rtl/chk/mw_track_bank_chk.sv
rtl/chk/mw_track_channel_chk.sv
rtl/chk/mw_acq_code_chk.sv
rtl/chk/mw_acq_search_chk.sv
rtl/chk/mw_acq_noncoh_chk.sv
rtl/chk/mw_acq_peak_chk.sv
rtl/chk/mw_acq_front_chk.sv
rtl/chk/mw_acq_ctrl_chk.sv
rtl/chk/mw_acq_chk.sv
rtl/chk/mw_acq_capture_chk.sv
rtl/chk/mw_acq_prop_chk.sv
