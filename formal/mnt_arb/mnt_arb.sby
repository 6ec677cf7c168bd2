[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I . --top els_mnt_arb_formal els_mnt_arb.v mnt_arb_formal.sv
prep -top els_mnt_arb_formal

[files]
../../rtl/include/els_defs.vh
../../rtl/chan/els_mnt_arb.v
mnt_arb_formal.sv
