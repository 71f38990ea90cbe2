+incdir+rtl
rtl/chk/mw_regs_chk.sv
