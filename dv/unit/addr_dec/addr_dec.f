+incdir+../../../rtl/include
../../../rtl/front/els_addr_dec_lookup.v
../../../rtl/front/els_addr_dec.v
../../../rtl/checkers/els_addr_dec_chk.sv
