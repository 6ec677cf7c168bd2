+incdir+include
common/els_rst_sync.v
common/els_sync2.v
common/els_clk_gate.v
common/els_ram_1r1w.v
common/els_fifo.v
common/els_fifo_ctrl.v
front/els_sys_burst.v
front/els_sys_slice.v
front/els_sys_rmerge.v
front/els_sys_wpack.v
front/els_sys_wreq.v
front/els_sys_port.v
front/els_xip_port.v
front/els_xip_buf.v
front/els_xip.v
front/els_addr_dec_lookup.v
front/els_addr_dec.v
front/els_tmpl.v
front/els_regs_cs.v
front/els_regs_commit.v
front/els_regs_trk.v
front/els_regs_glb.v
front/els_regs_apb.v
front/els_regs_tab.v
front/els_regs.v
front/els_tset.v
front/els_pwr_cs.v
front/els_pwr.v
chan/els_chan.v
chan/els_sched_table.v
chan/els_sched_issue.v
chan/els_sched.v
chan/els_split.v
chan/els_wbuf.v
chan/els_rbuf.v
chan/els_seq.v
chan/els_rdp.v
chan/els_wrp.v
chan/els_mnt_allow.v
chan/els_mnt_arb.v
chan/els_train_edge.v
chan/els_train_side.v
chan/els_train_ck.v
chan/els_train_read.v
chan/els_train_sweep.v
chan/els_train_verify.v
chan/els_train_load.v
chan/els_train_meas.v
chan/els_train_window.v
chan/els_train.v
chan/els_trk_ladder.v
chan/els_trk_reading.v
chan/els_trk_loop.v
chan/els_trk_cs.v
chan/els_trk.v
pred/els_pred_sie.v
pred/els_pred_eval.v
pred/els_pred.v
top/els_psramc.v
