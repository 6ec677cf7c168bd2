+incdir+../../../rtl/include
../../../rtl/common/els_fifo_ctrl.v
../../../rtl/common/els_fifo.v
../../../rtl/common/els_clk_gate.v
../../../rtl/common/els_ram_1r1w.v
../../../rtl/chan/els_split.v
../../../rtl/chan/els_sched_table.v
../../../rtl/chan/els_sched_issue.v
../../../rtl/chan/els_sched.v
../../../rtl/chan/els_wbuf.v
../../../rtl/chan/els_rbuf.v
../../../rtl/chan/els_seq.v
../../../rtl/chan/els_rdp.v
../../../rtl/chan/els_wrp.v
../../../rtl/chan/els_mnt_allow.v
../../../rtl/chan/els_mnt_arb.v
../../../rtl/chan/els_train_edge.v
../../../rtl/chan/els_train_side.v
../../../rtl/chan/els_train_ck.v
../../../rtl/chan/els_train_read.v
../../../rtl/chan/els_train_sweep.v
../../../rtl/chan/els_train_verify.v
../../../rtl/chan/els_train_load.v
../../../rtl/chan/els_train_meas.v
../../../rtl/chan/els_train_window.v
../../../rtl/chan/els_train.v
../../../rtl/chan/els_trk_ladder.v
../../../rtl/chan/els_trk_reading.v
../../../rtl/chan/els_trk_loop.v
../../../rtl/chan/els_trk_cs.v
../../../rtl/chan/els_trk.v
../../../rtl/chan/els_chan.v
../../../rtl/checkers/els_fifo_ctrl_chk.sv
../../../rtl/checkers/els_wbuf_chk.sv
../../../rtl/checkers/els_rbuf_chk.sv
../../../rtl/checkers/els_seq_chk.sv
../../../rtl/checkers/els_rdp_chk.sv
../../../rtl/checkers/els_wrp_chk.sv
../../../rtl/checkers/els_sched_table_chk.sv
../../../rtl/checkers/els_sched_issue_chk.sv
../../../rtl/checkers/els_split_chk.sv
../../../rtl/checkers/els_mnt_arb_chk.sv
../../../rtl/checkers/els_mnt_allow_chk.sv
../../../rtl/checkers/els_train_chk.sv
../../../rtl/checkers/els_train_edge_chk.sv
../../../rtl/checkers/els_train_side_chk.sv
../../../rtl/checkers/els_train_sweep_chk.sv
../../../rtl/checkers/els_train_ck_chk.sv
../../../rtl/checkers/els_train_read_chk.sv
../../../rtl/checkers/els_train_verify_chk.sv
../../../rtl/checkers/els_train_load_chk.sv
../../../rtl/checkers/els_train_window_chk.sv
../../../rtl/checkers/els_trk_chk.sv
../../../rtl/checkers/els_trk_cs_chk.sv
../../../rtl/checkers/els_chan_chk.sv
