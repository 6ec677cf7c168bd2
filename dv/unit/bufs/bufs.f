+incdir+../../../rtl/include
../../../rtl/common/els_clk_gate.v
../../../rtl/common/els_ram_1r1w.v
../../../rtl/common/els_fifo_ctrl.v
../../../rtl/chan/els_wbuf.v
../../../rtl/chan/els_rbuf.v
../../../rtl/checkers/els_fifo_ctrl_chk.sv
../../../rtl/checkers/els_wbuf_chk.sv
../../../rtl/checkers/els_rbuf_chk.sv
tb_bufs.sv
