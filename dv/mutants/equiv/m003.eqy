# due_reg differs between the two designs until the first RUN request, so it
# is left unmatched, and every signal that reads it is grouped with
# running_reg into one partition, which PDR proves unbounded with no
# invariant given. The other partitions need no sequential reasoning.
[gold]
read_verilog -sv -I@RTL@ gold.v
prep -top mw_timebase_sched

[gate]
read_verilog -sv -I@RTL@ gate.v
prep -top mw_timebase_sched

[match *]
gold-nomatch due_reg
gate-nomatch due_reg

[collect *]
group step_now,running,running_reg,recheck_reg,move_ok,armed_back,epoch_due,epoch_fire,empty_fire,epoch_stb,epoch_empty,adv_active,retreat_do,advance_do,settle_do,recheck_skip,form_start

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
pin mw_timebase_sched.adv_active
