[tasks]
prove
cover
allow

[options]
prove: mode prove
allow: mode prove
cover: mode cover
cover: depth 20

[engines]
prove: abc pdr
allow: abc pdr
cover: smtbmc yices

[script]
prove: read_slang -I . --top els_mnt_arb_formal els_mnt_allow.v els_mnt_arb.v mnt_arb_formal.sv
cover: read_slang -I . --top els_mnt_arb_formal els_mnt_allow.v els_mnt_arb.v mnt_arb_formal.sv
allow: read_slang -I . -D ALLOW_PROOF --top els_mnt_arb_formal els_mnt_allow.v els_mnt_arb.v mnt_arb_formal.sv
prep -top els_mnt_arb_formal
cover: cutpoint els_mnt_arb_formal/w:u_dut.u_allow.al_level_q

[files]
../../rtl/include/els_defs.vh
../../rtl/chan/els_mnt_allow.v
../../rtl/chan/els_mnt_arb.v
mnt_arb_formal.sv
