# rem_carry_reg differs between the two designs only in the first clock after
# reset, and a channel takes the carry only in a clock in which it advances,
# which no channel does while its mode is idle. The carry, the nets that
# bring it to the channels' code NCOs and the channels' advance conditions
# are left unmatched, and every channel's mode is grouped with the registers
# that take the carry and with the running outputs, so that partition is
# proved by induction with no invariant given. The code RAM is a black box,
# the same in both designs.
[gold]
read_slang -I@RTL@ --top mw_track_bank --blackboxed-module mw_ram_2p gold.v @RTL@/mw_track_channel.v @RTL@/mw_track_lead.v @RTL@/mw_track_arbiter.v @RTL@/mw_ram_2p.v @RTL@/../dv/macros/RM_IHPSG13_2P_512x32_c2_bm_bist.v @RTL@/../dv/macros/mw_sram_2p_model.v
prep -top mw_track_bank
flatten
memory_map
opt_clean

[gate]
read_slang -I@RTL@ --top mw_track_bank --blackboxed-module mw_ram_2p gate.v @RTL@/mw_track_channel.v @RTL@/mw_track_lead.v @RTL@/mw_track_arbiter.v @RTL@/mw_ram_2p.v @RTL@/../dv/macros/RM_IHPSG13_2P_512x32_c2_bm_bist.v @RTL@/../dv/macros/mw_sram_2p_model.v
prep -top mw_track_bank
flatten
memory_map
opt_clean

[match mw_track_bank]
gold-nomatch rem_carry_reg
gate-nomatch rem_carry_reg
gold-nomatch /g_channel\[\d+\]\.u_channel\.(code_carry|code_inc|code_sum|advance|start_now|running)/
gate-nomatch /g_channel\[\d+\]\.u_channel\.(code_carry|code_inc|code_sum|advance|start_now|running)/

[collect *]
group ch_running,/g_channel\[\d+\]\.u_channel\.(mode_reg|code_frac_reg|chip_step_reg)/

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
