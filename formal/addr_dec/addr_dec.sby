[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I . --top els_addr_dec_formal els_addr_dec_lookup.v els_addr_dec.v addr_dec_formal.sv
prep -top els_addr_dec_formal

[files]
../../rtl/include/els_defs.vh
../../rtl/front/els_addr_dec_lookup.v
../../rtl/front/els_addr_dec.v
addr_dec_formal.sv
