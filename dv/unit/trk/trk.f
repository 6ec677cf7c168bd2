+incdir+../../../rtl/include
../../../rtl/chan/els_trk_cs.v
../../../rtl/chan/els_trk.v
../../../rtl/checkers/els_trk_cs_chk.sv
../../../rtl/checkers/els_trk_chk.sv
