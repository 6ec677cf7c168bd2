+incdir+../../../rtl/include
../../../rtl/common/els_fifo.v
../../../rtl/chan/els_split.v
../../../rtl/chan/els_sched.v
../../../rtl/checkers/els_split_chk.sv
../../../rtl/checkers/els_sched_chk.sv
