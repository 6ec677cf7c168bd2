[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -I . --top els_split_formal els_split.v split_formal.sv
prep -top els_split_formal

[files]
../../rtl/include/els_defs.vh
../../rtl/chan/els_split.v
split_formal.sv
