# The whole design is about 343,000 cells, so the router takes it one unit at a
# time, each under 40,000 cells. The time solution, the tracking bank and the
# acquisition are over that and are taken by their modules, the acquisition at
# the size of its small tests. The bank is also taken whole with two channels,
# and the search core and noncoherent store with 32 taps.
PNR_UNITS ?= dac_spi dump_fifo pps timebase regs loop_engine discipline \
  sol_pred sol_math sol_step sol_store sol_median sol_wmean sol_offset sol_keep \
  track_channel track_arbiter track_lead track_bank \
  acq_ctrl acq_capture acq_front acq_code acq_peak acq_prop acq_search acq_noncoh

# top module of each unit
dac_spi_TOP = mw_dac_spi
dump_fifo_TOP = mw_dump_fifo
pps_TOP = mw_pps
timebase_TOP = mw_timebase
regs_TOP = mw_regs
loop_engine_TOP = mw_loop_engine
discipline_TOP = mw_discipline
sol_pred_TOP = mw_sol_pred
sol_math_TOP = mw_sol_math
sol_step_TOP = mw_sol_step
sol_store_TOP = mw_sol_store
sol_median_TOP = mw_sol_median
sol_wmean_TOP = mw_sol_wmean
sol_offset_TOP = mw_sol_offset
sol_keep_TOP = mw_sol_keep
track_channel_TOP = mw_track_channel
track_arbiter_TOP = mw_track_arbiter
track_lead_TOP = mw_track_lead
acq_ctrl_TOP = mw_acq_ctrl
acq_capture_TOP = mw_acq_capture
acq_front_TOP = mw_acq_front
acq_code_TOP = mw_acq_code
acq_peak_TOP = mw_acq_peak
acq_prop_TOP = mw_acq_prop
track_bank_TOP = mw_track_bank
acq_search_TOP = mw_acq_search
acq_noncoh_TOP = mw_acq_noncoh

# defines of the reduced acquisition
ACQ_SMALL = MW_ACQ_GROUPS=2 MW_ACQ_BINS=3 MW_ACQ_MS=1
acq_ctrl_DEFINES = $(ACQ_SMALL)
acq_capture_DEFINES = $(ACQ_SMALL)
acq_front_DEFINES = $(ACQ_SMALL)
acq_code_DEFINES = $(ACQ_SMALL)
acq_peak_DEFINES = $(ACQ_SMALL)
acq_prop_DEFINES = $(ACQ_SMALL)

# the bank with two channels, the search core and noncoherent store with 32 taps
track_bank_DEFINES = MW_NCH=2
acq_search_DEFINES = $(ACQ_SMALL) MW_ACQ_TAPS=32 MW_ACQ_TAP_W=5
acq_noncoh_DEFINES = $(ACQ_SMALL) MW_ACQ_TAPS=32 MW_ACQ_TAP_W=5

# SRAM macros in a unit
dump_fifo_MACROS = RM_IHPSG13_2P_256x32_c2_bm_bist
loop_engine_MACROS = RM_IHPSG13_2P_256x32_c2_bm_bist
track_bank_MACROS = RM_IHPSG13_2P_512x32_c2_bm_bist

# Small units get a fixed die, width and height in um, because the power ring
# needs a core of about 100 um and the 256x32 macro is 703 um wide.
dac_spi_DIE = 200 200
dump_fifo_DIE = 820 340
track_arbiter_DIE = 200 200
track_lead_DIE = 200 200
acq_front_DIE = 250 250
acq_capture_DIE = 250 250
sol_wmean_DIE = 250 250
