+incdir+../../../rtl/include
../../../rtl/front/els_tmpl.v
../../../rtl/front/els_tset.v
../../../rtl/front/els_regs_cs.v
../../../rtl/front/els_regs_trk.v
../../../rtl/front/els_regs_commit.v
../../../rtl/front/els_regs.v
../../../rtl/checkers/els_regs_chk.sv
../../../rtl/checkers/els_tset_chk.sv
tb_regs.sv
../../../rtl/front/els_regs_glb.v
../../../rtl/front/els_regs_apb.v
../../../rtl/front/els_regs_tab.v
../../../rtl/checkers/els_regs_apb_chk.sv
