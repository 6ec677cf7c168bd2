[tasks]
prove
progress
cover

[options]
prove: mode prove
progress: mode bmc
progress: depth 60
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
progress: abc bmc3
cover: smtbmc yices

[script]
prove: read_slang -I . --top els_pwr_formal els_sync2.v els_pwr_cs.v els_pwr.v pwr_formal.sv
progress: read_slang -I . -D PWR_PROGRESS --top els_pwr_formal els_sync2.v els_pwr_cs.v els_pwr.v pwr_formal.sv
cover: read_slang -I . --top els_pwr_formal els_sync2.v els_pwr_cs.v els_pwr.v pwr_formal.sv
prep -top els_pwr_formal
techmap t:$shiftx
setundef -anyseq

[files]
../../rtl/include/els_defs.vh
../../rtl/common/els_sync2.v
../../rtl/front/els_pwr_cs.v
../../rtl/front/els_pwr.v
pwr_formal.sv
