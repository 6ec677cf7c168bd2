[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -I . --top els_fifo_ctrl_formal els_ram_1r1w.v els_fifo_ctrl.v els_wbuf.v els_rbuf.v fifo_ctrl_formal.sv
prep -top els_fifo_ctrl_formal

[files]
../../rtl/include/els_defs.vh
../../rtl/common/els_ram_1r1w.v
../../rtl/common/els_fifo_ctrl.v
../../rtl/chan/els_wbuf.v
../../rtl/chan/els_rbuf.v
fifo_ctrl_formal.sv
