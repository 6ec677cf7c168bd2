+incdir+../../../rtl/include
../../../rtl/chan/els_trk_loop.v
../../../rtl/chan/els_trk_cs.v
../../../rtl/checkers/els_trk_cs_chk.sv
