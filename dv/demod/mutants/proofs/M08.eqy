# Without these groups the partitioner makes a fragment for every carrier of
# every bank and runs out of memory. The wide selects become mux trees.
[gold]
bmuxmap
demuxmap
opt_clean

[gate]
bmuxmap
demuxmap
opt_clean

[collect *]
group list_*
group lws_*
group bank_*

# SAT runs out of memory on the partition of the list bases. Its registers
# are its own outputs, so induction of depth 1 decides it.
[strategy bases]
use sby
depth 1
engine smtbmc bitwuzla
pin oc_demod_plan.list_base
