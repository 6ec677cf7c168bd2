// Assertions for the code moves of the training engine.
module els_train_load_chk (
    clk,
    rst_n,
    ld_store_prep,
    ld_store,
    ld_write_back,
    ld_set_read,
    ld_set_move,
    ld_set_load,
    ld_verify,
    ld_invalidate,
    ld_set_loaded,
    tr_ts_we,
    tr_ld_valid
);

  input logic clk;
  input logic rst_n;
  input logic ld_store_prep;
  input logic ld_store;
  input logic ld_write_back;
  input logic ld_set_read;
  input logic ld_set_move;
  input logic ld_set_load;
  input logic ld_verify;
  input logic ld_invalidate;
  input logic ld_set_loaded;
  input logic tr_ts_we;
  input logic tr_ld_valid;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire [7:0] steps = {
    ld_store_prep,
    ld_store,
    ld_write_back,
    ld_set_read,
    ld_set_move,
    ld_set_load,
    ld_verify,
    ld_invalidate
  };

  a_one_step :
  assert property ($onehot0(steps));
  a_set_write_cause :
  assert property (tr_ts_we |-> $past(
      ld_store || ld_write_back || (ld_invalidate && ld_set_loaded)
  ));
  a_load_cause :
  assert property (tr_ld_valid |-> $past(ld_store || ld_set_load || ld_verify));
  a_store_writes_both :
  assert property (ld_store |=> tr_ts_we && tr_ld_valid);
  a_set_moved_in_order :
  assert property (ld_set_move |-> $past(ld_set_read));

endmodule

bind els_train_load els_train_load_chk u_chk (.*);
