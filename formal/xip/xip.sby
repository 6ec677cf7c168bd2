[tasks]
bmc
cover
cover_wrap

[options]
bmc: mode bmc
bmc: depth 16
cover: mode cover
cover: depth 12
cover_wrap: mode cover
cover_wrap: depth 16

[engines]
bmc: abc bmc3
cover: smtbmc yices
cover_wrap: smtbmc yices

[script]
bmc: read_slang -I . --top els_xip_formal els_fifo.v els_clk_gate.v els_xip_port.v els_xip_buf.v els_xip.v xip_formal.sv
cover: read_slang -I . -D XIP_COVER --top els_xip_formal els_fifo.v els_clk_gate.v els_xip_port.v els_xip_buf.v els_xip.v xip_formal.sv
cover_wrap: read_slang -I . -D XIP_COVER -D XIP_COVER_WRAP --top els_xip_formal els_fifo.v els_clk_gate.v els_xip_port.v els_xip_buf.v els_xip.v xip_formal.sv
prep -top els_xip_formal

[files]
../../rtl/include/els_defs.vh
../../rtl/common/els_fifo.v
../../rtl/common/els_clk_gate.v
../../rtl/front/els_xip_port.v
../../rtl/front/els_xip_buf.v
../../rtl/front/els_xip.v
xip_formal.sv
