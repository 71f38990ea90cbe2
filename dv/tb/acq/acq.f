+incdir+rtl
rtl/mw_ram_1p.v
rtl/mw_ram_2p.v
dv/macros/RM_IHPSG13_1P_1024x64_c2_bm_bist.v
dv/macros/RM_IHPSG13_2P_512x32_c2_bm_bist.v
dv/macros/RM_IHPSG13_2P_256x32_c2_bm_bist.v
dv/macros/mw_sram_2p_model.v
rtl/mw_acq_front.v
rtl/mw_acq_capture.v
rtl/mw_acq_code.v
rtl/mw_acq_search.v
rtl/mw_acq_noncoh.v
rtl/mw_acq_peak.v
rtl/mw_acq_prop.v
rtl/mw_acq_rotation.v
rtl/mw_acq_decide.v
rtl/mw_acq_pass.v
rtl/mw_acq_handover.v
rtl/mw_acq_ctrl.v
rtl/mw_acq.v
rtl/chk/mw_acq_front_chk.sv
rtl/chk/mw_acq_capture_chk.sv
rtl/chk/mw_acq_code_chk.sv
rtl/chk/mw_acq_search_chk.sv
rtl/chk/mw_acq_noncoh_chk.sv
rtl/chk/mw_acq_peak_chk.sv
rtl/chk/mw_acq_prop_chk.sv
rtl/chk/mw_acq_ctrl_chk.sv
rtl/chk/mw_acq_chk.sv
dv/tb/acq/tb_acq.sv
