`verilator_config

// The write port of a two-port macro never reads, so its data output is left open.
lint_off -rule PINCONNECTEMPTY -file "*rtl/mw_ram_2p.v" -match "*A_DOUT*"
