# Row 5 (pipe_stale reset value): every ipk_keys output equal in every cycle, proved
# unbounded with no input assumptions. The key RAM is a black box of both designs.
# The partitions that hold pipe_valid and pipe_stale go to abc pdr, which starts
# them from any state with rst_ni free, and the rest are proved by SAT.

[gold]
read_slang -DSYNTHESIS --empty-blackboxes -f gold.f --top ipk_keys
prep -top ipk_keys
async2sync

[gate]
read_slang -DSYNTHESIS --empty-blackboxes -f gate.f --top ipk_keys
prep -top ipk_keys
async2sync

# Left unmatched so that the partition carries the pipe_valid gate
[match ipk_keys]
gold-nomatch pipe_stale
gold-nomatch pipe_valid

[strategy sat]
use sat
depth 1

[strategy sby]
use sby
engine abc pdr
