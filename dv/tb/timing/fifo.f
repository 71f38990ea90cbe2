+incdir+rtl
rtl/mw_ram_2p.v
rtl/mw_dump_fifo.v
dv/macros/RM_IHPSG13_2P_256x32_c2_bm_bist.v
dv/macros/mw_sram_2p_model.v
rtl/chk/mw_dump_fifo_chk.sv
dv/tb/timing/tb_fifo.sv
