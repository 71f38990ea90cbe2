+incdir+rtl
rtl/mw_ram_1p.v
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
dv/macros/RM_IHPSG13_1P_1024x64_c2_bm_bist.v
dv/tb/acq/tb_acq_figure.sv
