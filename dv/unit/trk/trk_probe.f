+incdir+../../../rtl/include
../../../rtl/chan/els_trk_ladder.v
../../../rtl/chan/els_trk_reading.v
tb_trk_probe.sv
