// Assertions for the pattern reads of the training engine.
module els_train_read_chk (
    clk,
    rst_n,
    rd_train,
    rd_verify,
    sw_rd_req,
    vf_rd_req,
    tr_op_valid,
    tr_op_ready,
    tr_res_valid,
    rd_sw_done,
    rd_vf_done,
    rd_issued_q,
    rd_rt_take,
    tr_rxdly_we
);

  input logic clk;
  input logic rst_n;
  input logic rd_train;
  input logic rd_verify;
  input logic sw_rd_req;
  input logic vf_rd_req;
  input logic tr_op_valid;
  input logic tr_op_ready;
  input logic tr_res_valid;
  input logic rd_sw_done;
  input logic rd_vf_done;
  input logic rd_issued_q;
  input logic rd_rt_take;
  input logic tr_rxdly_we;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // OWNER
  a_sweep_reads_in_training :
  assert property (sw_rd_req |-> rd_train);
  a_verify_reads_in_verify :
  assert property (vf_rd_req |-> rd_verify);
  a_one_owner :
  assert property (!(rd_train && rd_verify));

  // ONE READ AT A TIME, EACH ANSWERED ONCE
  a_no_request_in_flight :
  assert property (rd_issued_q |-> !tr_op_valid);
  a_result_owed :
  assert property (tr_res_valid |-> rd_issued_q);
  a_done_one_owner :
  assert property (!(rd_sw_done && rd_vf_done));

  // REQUESTS HELD UNTIL THEIR RESULT
  a_sweep_held :
  assert property (rd_train && sw_rd_req && !rd_sw_done |=> sw_rd_req);
  a_verify_held :
  assert property (rd_verify && vf_rd_req && !rd_vf_done |=> vf_rd_req);
  a_owner_stays :
  assert property (rd_issued_q |-> $stable(rd_verify));

  // ROUND TRIP WRITTEN ONLY AT THE END OF STEP 1
  a_rxdly_at_step1_end :
  assert property (tr_rxdly_we |-> $past(rd_rt_take));

  c_sweep_read :
  cover property (rd_sw_done);
  c_verify_read :
  cover property (rd_vf_done);

endmodule

bind els_train_read els_train_read_chk u_chk (.*);
