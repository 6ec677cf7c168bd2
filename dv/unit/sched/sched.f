+incdir+../../../rtl/include
../../../rtl/common/els_fifo.v
../../../rtl/chan/els_split.v
../../../rtl/chan/els_sched_table.v
../../../rtl/chan/els_sched_issue.v
../../../rtl/chan/els_sched.v
../../../rtl/checkers/els_split_chk.sv
../../../rtl/checkers/els_sched_table_chk.sv
../../../rtl/checkers/els_sched_issue_chk.sv
