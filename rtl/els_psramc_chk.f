+incdir+include
checkers/els_sys_port_chk.sv
checkers/els_xip_port_chk.sv
checkers/els_xip_buf_chk.sv
checkers/els_xip_chk.sv
checkers/els_addr_dec_chk.sv
checkers/els_regs_chk.sv
checkers/els_regs_apb_chk.sv
checkers/els_fifo_ctrl_chk.sv
checkers/els_wbuf_chk.sv
checkers/els_rbuf_chk.sv
checkers/els_seq_chk.sv
checkers/els_rdp_chk.sv
checkers/els_wrp_chk.sv
checkers/els_sched_table_chk.sv
checkers/els_sched_issue_chk.sv
checkers/els_split_chk.sv
checkers/els_chan_chk.sv
checkers/els_mnt_arb_chk.sv
checkers/els_mnt_allow_chk.sv
checkers/els_train_chk.sv
checkers/els_train_edge_chk.sv
checkers/els_train_side_chk.sv
checkers/els_train_sweep_chk.sv
checkers/els_train_ck_chk.sv
checkers/els_train_read_chk.sv
checkers/els_train_verify_chk.sv
checkers/els_train_load_chk.sv
checkers/els_train_window_chk.sv
checkers/els_trk_cs_chk.sv
checkers/els_trk_chk.sv
checkers/els_pred_chk.sv
checkers/els_pwr_chk.sv
checkers/els_tset_chk.sv
