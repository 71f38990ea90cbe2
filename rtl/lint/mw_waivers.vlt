`verilator_config

// The write port of a two-port macro never reads, so its data output is left open.
lint_off -rule PINCONNECTEMPTY -file "*rtl/mw_ram_2p.v" -match "*A_DOUT*"

// The acquisition modules keep the specification's port name abort, which is only a C++ library name.
lint_off -rule SYMRSVDWORD -file "*rtl/mw_acq*.v" -match "*'abort'*"
