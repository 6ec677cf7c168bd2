+incdir+../../../rtl/include
../../../rtl/common/els_fifo.v
../../../rtl/common/els_clk_gate.v
../../../rtl/common/els_ram_1r1w.v
../../../rtl/chan/els_split.v
../../../rtl/chan/els_sched.v
../../../rtl/chan/els_wbuf.v
../../../rtl/chan/els_rbuf.v
../../../rtl/chan/els_seq.v
../../../rtl/chan/els_rdp.v
../../../rtl/chan/els_wrp.v
../../../rtl/chan/els_chan.v
../../../rtl/checkers/els_wbuf_chk.sv
../../../rtl/checkers/els_rbuf_chk.sv
../../../rtl/checkers/els_seq_chk.sv
../../../rtl/checkers/els_rdp_chk.sv
../../../rtl/checkers/els_wrp_chk.sv
../../../rtl/checkers/els_sched_chk.sv
../../../rtl/checkers/els_split_chk.sv
../../../rtl/checkers/els_chan_chk.sv
