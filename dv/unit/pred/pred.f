+incdir+../../../rtl/include
../../../rtl/common/els_clk_gate.v
../../../rtl/common/els_ram_1r1w.v
../../../rtl/pred/els_pred_sie.v
../../../rtl/pred/els_pred_eval.v
../../../rtl/pred/els_pred.v
../../../rtl/checkers/els_pred_chk.sv
