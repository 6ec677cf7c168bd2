+incdir+include
checkers/els_sys_port_chk.sv
checkers/els_xip_port_chk.sv
checkers/els_xip_buf_chk.sv
checkers/els_addr_dec_chk.sv
checkers/els_regs_chk.sv
checkers/els_wbuf_chk.sv
checkers/els_rbuf_chk.sv
checkers/els_seq_chk.sv
checkers/els_rdp_chk.sv
checkers/els_wrp_chk.sv
checkers/els_sched_chk.sv
checkers/els_split_chk.sv
checkers/els_chan_chk.sv
