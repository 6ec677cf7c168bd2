[tasks]
prove
bmc
chain
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 24
chain: mode bmc
chain: depth 28
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
bmc: abc bmc3
chain: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -I . -D SCHED_PROVE --top els_sched_formal els_fifo.v els_split.v els_sched_table.v els_sched_issue.v els_sched.v sched_formal.sv
bmc: read_slang -I . -D SCHED_BMC --top els_sched_formal els_fifo.v els_split.v els_sched_table.v els_sched_issue.v els_sched.v sched_formal.sv
chain: read_slang -I . -D SCHED_CHAIN --top els_sched_formal els_fifo.v els_split.v els_sched_table.v els_sched_issue.v els_sched.v sched_formal.sv
cover: read_slang -I . -D SCHED_BMC --top els_sched_formal els_fifo.v els_split.v els_sched_table.v els_sched_issue.v els_sched.v sched_formal.sv
prep -top els_sched_formal

[files]
../../rtl/include/els_defs.vh
../../rtl/common/els_fifo.v
../../rtl/chan/els_split.v
../../rtl/chan/els_sched_table.v
../../rtl/chan/els_sched_issue.v
../../rtl/chan/els_sched.v
sched_formal.sv
