+incdir+../../../rtl/include
../../../rtl/common/els_clk_gate.v
../../../rtl/common/els_fifo.v
../../../rtl/front/els_xip_port.v
../../../rtl/front/els_xip_buf.v
../../../rtl/front/els_xip.v
../../../rtl/checkers/els_xip_port_chk.sv
../../../rtl/checkers/els_xip_buf_chk.sv
../../../rtl/checkers/els_xip_chk.sv
