[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 11
cover: mode cover
cover: depth 12

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
bmc: read_slang -I . --top els_sys_port_formal els_fifo.v els_sys_slice.v els_sys_burst.v els_sys_rmerge.v els_sys_wpack.v els_sys_wreq.v els_sys_port.v sys_port_formal.sv
cover: read_slang -I . -D SYS_COVER --top els_sys_port_formal els_fifo.v els_sys_slice.v els_sys_burst.v els_sys_rmerge.v els_sys_wpack.v els_sys_wreq.v els_sys_port.v sys_port_formal.sv
prep -top els_sys_port_formal

[files]
../../rtl/include/els_defs.vh
../../rtl/common/els_fifo.v
../../rtl/front/els_sys_slice.v
../../rtl/front/els_sys_burst.v
../../rtl/front/els_sys_rmerge.v
../../rtl/front/els_sys_wpack.v
../../rtl/front/els_sys_wreq.v
../../rtl/front/els_sys_port.v
sys_port_formal.sv
