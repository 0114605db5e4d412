# Row 10 (out_square reset value): every ipk_alu output equal in every cycle, with
# rsp_o compared only while rsp_valid_o is high, proved unbounded with no input
# assumptions. The squarer is a black box of both designs. The partitions that hold
# out_remaining and out_square go to abc pdr, which starts them from any state with
# rst_ni free, and the rest are proved by SAT.

[gold]
read_slang -DSYNTHESIS --empty-blackboxes -f gold.f ipk_alu_observed.sv --top ipk_alu_observed
prep -top ipk_alu_observed
async2sync

[gate]
read_slang -DSYNTHESIS --empty-blackboxes -f gate.f ipk_alu_observed.sv --top ipk_alu_observed
prep -top ipk_alu_observed
async2sync

# Left unmatched so that the partition carries the rsp_valid_o gate. The raw
# result beat (rsp, u_alu.rsp_o) is not an output and differs while rsp_valid_o is low.
[match ipk_alu_observed]
gold-nomatch rsp
gold-nomatch u_alu.rsp_o
gold-nomatch u_alu.out_square
gold-nomatch u_alu.out_remaining

# The valid gate of the result is pulled into the partitions that read it
[partition ipk_alu_observed]
amend rsp_valid_o
amend u_alu.rsp_valid_o

[strategy sat]
use sat
depth 1

[strategy sby]
use sby
engine abc pdr
