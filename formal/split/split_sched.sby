[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 26

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -I . -D SCHED_SPLIT --top els_sched_formal els_fifo.v els_split.v els_sched_table.v els_sched_issue.v els_sched.v sched_formal.sv
prep -top els_sched_formal

[files]
../../rtl/include/els_defs.vh
../../rtl/common/els_fifo.v
../../rtl/chan/els_split.v
../../rtl/chan/els_sched_table.v
../../rtl/chan/els_sched_issue.v
../../rtl/chan/els_sched.v
../sched/sched_formal.sv
