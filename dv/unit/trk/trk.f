+incdir+../../../rtl/include
../../../rtl/chan/els_trk_ladder.v
../../../rtl/chan/els_trk_reading.v
../../../rtl/chan/els_trk_loop.v
../../../rtl/chan/els_trk_cs.v
../../../rtl/chan/els_trk.v
../../../rtl/checkers/els_trk_cs_chk.sv
../../../rtl/checkers/els_trk_chk.sv
