+incdir+rtl
rtl/mw_ram_1p.v
rtl/mw_ram_2p.v
rtl/mw_div_iter.v
rtl/mw_cn0_table.v
rtl/mw_acq.v
rtl/mw_acq_capture.v
rtl/mw_acq_code.v
rtl/mw_acq_ctrl.v
rtl/mw_acq_decide.v
rtl/mw_acq_handover.v
rtl/mw_acq_front.v
rtl/mw_acq_noncoh.v
rtl/mw_acq_pass.v
rtl/mw_acq_peak.v
rtl/mw_acq_prop.v
rtl/mw_acq_rotation.v
rtl/mw_acq_search.v
rtl/mw_dac_spi.v
rtl/mw_disc_aid.v
rtl/mw_disc_limits.v
rtl/mw_disc_loop.v
rtl/mw_disc_math.v
rtl/mw_disc_meas.v
rtl/mw_disc_ref.v
rtl/mw_disc_shadow.v
rtl/mw_disc_step.v
rtl/mw_disc_trans.v
rtl/mw_discipline.v
rtl/mw_dump_fifo.v
rtl/mw_loop_bitsync.v
rtl/mw_loop_cn0.v
rtl/mw_loop_cordic.v
rtl/mw_loop_disc.v
rtl/mw_loop_engine.v
rtl/mw_loop_filter.v
rtl/mw_loop_lock.v
rtl/mw_loop_mul.v
rtl/mw_loop_record.v
rtl/mw_loop_seq.v
rtl/mw_pps.v
rtl/mw_regs.v
rtl/mw_regs_acq.v
rtl/mw_regs_apb.v
rtl/mw_regs_channel.v
rtl/mw_regs_config.v
rtl/mw_regs_status.v
rtl/mw_regs_windows.v
rtl/mw_sol_alu.v
rtl/mw_sol_keep.v
rtl/mw_sol_math.v
rtl/mw_sol_median.v
rtl/mw_sol_offset.v
rtl/mw_sol_pred.v
rtl/mw_sol_step.v
rtl/mw_sol_store.v
rtl/mw_sol_wmean.v
rtl/mw_time_solution.v
rtl/mw_timebase.v
rtl/mw_timebase_count.v
rtl/mw_timebase_sched.v
rtl/mw_timebase_target.v
rtl/mw_track_arbiter.v
rtl/mw_track_bank.v
rtl/mw_track_channel.v
rtl/mw_track_lead.v
rtl/mw_gpsdo_top.v
