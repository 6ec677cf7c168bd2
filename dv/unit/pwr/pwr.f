+incdir+../../../rtl/include
../../../rtl/common/els_sync2.v
../../../rtl/front/els_pwr_cs.v
../../../rtl/front/els_pwr.v
../../../rtl/checkers/els_pwr_chk.sv
