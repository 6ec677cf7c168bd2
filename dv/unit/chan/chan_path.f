+incdir+../../../rtl/include
../../../rtl/common/els_fifo.v
../../../rtl/chan/els_seq.v
../../../rtl/chan/els_rdp.v
../../../rtl/chan/els_wrp.v
tb_chan_path.sv
../../../rtl/checkers/els_seq_chk.sv
../../../rtl/checkers/els_rdp_chk.sv
../../../rtl/checkers/els_wrp_chk.sv
