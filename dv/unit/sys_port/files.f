+incdir+../../../rtl/include
../../../rtl/common/els_fifo.v
../../../rtl/front/els_sys_burst.v
../../../rtl/front/els_sys_slice.v
../../../rtl/front/els_sys_rmerge.v
../../../rtl/front/els_sys_wpack.v
../../../rtl/front/els_sys_wreq.v
../../../rtl/front/els_sys_port.v
../../../rtl/checkers/els_sys_port_chk.sv
