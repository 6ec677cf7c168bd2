// Assertions for the APB register block, commit drain and maintenance port.
// Assertions sample the asynchronous reset on the clock, which is intended here
/* verilator lint_off SYNCASYNCNET */
module els_regs_chk (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pready,
    rg_hold,
    ch_idle,
    rg_apply,
    rg_xip_flush,
    rg_cs_base,
    rg_cs_size_lg,
    rg_mt_valid,
    ch_mt_ready,
    rg_mt_kind,
    rg_mt_cs,
    rg_mt_tmpl,
    rg_cs_en,
    rg_pending,
    rg_refused,
    rg_mnt_busy,
    rg_mnt_cs,
    rg_pd_en,
    rg_pd_re,
    rg_pd_we,
    rg_code_we,
    rg_tr_start,
    tr_busy,
    cm_wake_req,
    cm_wake_verify,
    cm_sw_req,
    pm_close,
    pm_ack
);

  `include "els_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic psel;
  input logic penable;
  input logic pwrite;
  input logic [APB_ADDR_W-1:0] paddr;
  input logic [APB_DATA_W-1:0] pwdata;
  input logic [3:0] pstrb;
  input logic pready;
  input logic [NUM_CH-1:0] rg_hold;
  input logic [NUM_CH-1:0] ch_idle;
  input logic [NUM_CS-1:0] rg_apply;
  input logic rg_xip_flush;
  input logic [NUM_CS*BASE_W-1:0] rg_cs_base;
  input logic [NUM_CS*SIZE_LG_W-1:0] rg_cs_size_lg;
  input logic [NUM_CH-1:0] rg_mt_valid;
  input logic [NUM_CH-1:0] ch_mt_ready;
  input logic [NUM_CH*OP_KIND_W-1:0] rg_mt_kind;
  input logic [NUM_CH-1:0] rg_mt_cs;
  input logic [NUM_CH*TMPL_IDX_W-1:0] rg_mt_tmpl;
  input logic [NUM_CS-1:0] rg_cs_en;
  input logic [NUM_CS-1:0] rg_pending;
  input logic [NUM_CS-1:0] rg_refused;
  input logic rg_mnt_busy;
  input logic [CS_IDX_W-1:0] rg_mnt_cs;
  input logic rg_pd_en;
  input logic rg_pd_re;
  input logic rg_pd_we;
  input logic [NUM_CS-1:0] rg_code_we;
  input logic [NUM_CS-1:0] rg_tr_start;
  input logic [NUM_CS-1:0] tr_busy;
  input logic [NUM_CS-1:0] cm_wake_req;
  input logic [NUM_CS-1:0] cm_wake_verify;
  input logic [NUM_CH-1:0] cm_sw_req;
  input logic pm_close;
  input logic pm_ack;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // APB PROTOCOL
  a_enable_needs_select :
  assert property (penable |-> psel);
  a_setup_then_access :
  assert property (psel && !penable |=> psel && penable);
  a_enable_after_setup :
  assert property ($rose(penable) |-> $past(psel && !penable));
  a_setup_stable :
  assert property (psel && !penable |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));
  a_wait_stable :
  assert property (psel && penable && !pready |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  // MAINTENANCE PORT
  a_mt_one_channel :
  assert property ($onehot0(rg_mt_valid));
  a_mt_held :
  assert property ((rg_mt_valid & ~ch_mt_ready) != 0 |=> rg_mt_valid != 0 && $stable(
      rg_mt_valid
  ) && $stable(
      rg_mt_kind
  ) && $stable(
      rg_mt_cs
  ) && $stable(
      rg_mt_tmpl
  ));

  // COMMIT NEVER APPLIES WHILE ITS CHANNEL IS BUSY OR OPEN
  genvar cs;
  generate
    for (cs = 0; cs < NUM_CS; cs = cs + 1) begin : g_cs
      a_apply_idle :
      assert property (rg_apply[cs] |-> ch_idle[cs/CS_PER_CH] && rg_hold[cs/CS_PER_CH]);
    end
  endgenerate
  a_apply_one :
  assert property ($onehot0(rg_apply));

  // XIP FLUSH EXACTLY WHEN THE ADDRESS MAP MOVES
  wire [NUM_CS*(BASE_W+SIZE_LG_W+1)-1:0] active_map = {rg_cs_base, rg_cs_size_lg, rg_cs_en};
  a_flush_on_apply :
  assert property (rg_xip_flush |-> rg_apply != 0);
  a_flush_map_moves :
  assert property (rg_xip_flush |=> active_map != $past(active_map));
  a_map_moves_flush :
  assert property (active_map != $past(active_map) |-> $past(rg_xip_flush));
  c_flush :
  cover property (rg_xip_flush);

  // A REFUSED COMMIT NEVER HELD ITS CHANNEL
  a_refuse_unheld :
  assert property (rg_refused != 0 |-> rg_hold == 0);
  a_refuse_one :
  assert property ($onehot0(rg_refused));

  // MNT OPS ONLY RUN ON A DISABLED CS
  a_mnt_disabled :
  assert property (rg_mnt_busy |-> !rg_cs_en[rg_mnt_cs]);
  logic [NUM_CS-1:0] pending_past;
  always_ff @(posedge clk) pending_past <= rg_pending;
  a_mnt_start_free :
  assert property ($rose(rg_mnt_busy) |-> !pending_past[rg_mnt_cs]);

  // PREDICTOR TABLES ONLY WHILE THE PREDICTOR IS OFF
  a_pd_table_idle :
  assert property (rg_pd_re || rg_pd_we |-> !rg_pd_en);
  a_pd_one_access :
  assert property (!(rg_pd_re && rg_pd_we));

  // ONE FIRMWARE CODE LOAD AT A TIME, TRAINING ONLY FOR AN ENABLED CS
  a_code_one :
  assert property ($onehot0(rg_code_we));
  a_train_enabled :
  assert property ((rg_tr_start & ~rg_cs_en) == 0);

  // WAKE AND SWITCH STEPS OF A COMMIT RUN UNDER ITS HOLD
  a_wake_one :
  assert property ($onehot0(cm_wake_req));
  a_switch_one :
  assert property ($onehot0(cm_sw_req));
  a_switch_held :
  assert property ((cm_sw_req & ~rg_hold) == 0);
  generate
    for (cs = 0; cs < NUM_CS; cs = cs + 1) begin : g_step
      a_wake_held :
      assert property (cm_wake_req[cs] |-> rg_hold[cs/CS_PER_CH]);
      a_wake_before_enable :
      assert property (cm_wake_req[cs] && !cm_wake_verify[cs] |-> !rg_cs_en[cs]);
      a_verify_after_enable :
      assert property (cm_wake_verify[cs] |-> cm_wake_req[cs] && rg_cs_en[cs]);
      c_verify :
      cover property (cm_wake_verify[cs]);
      a_apply_not_training :
      assert property (rg_apply[cs] |-> !tr_busy[cs] && !pm_ack);
      c_wake :
      cover property (cm_wake_req[cs]);
    end
  endgenerate
  c_switch :
  cover property (cm_sw_req != 0);

  // A HOLD IS NEVER TAKEN IN A SLEEP CYCLE
  genvar ch;
  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_ch
      a_hold_outside_sleep :
      assert property ($rose(rg_hold[ch]) |-> $past(!pm_close && !pm_ack));
      c_hold_let_go :
      cover property ($fell(rg_hold[ch]) && pm_close && rg_pending != 0);
    end
  endgenerate
  c_apply_in_entry_drain :
  cover property (rg_apply != 0 && pm_close);

  // COMMIT RULES AND SEND
  // The rule stages and the send flag live in the commit unit, so they are read through it
  c_refuse_range :
  cover property (rg_refused != 0 && !u_commit.cm_range_ok_q);
  c_refuse_fit :
  cover property (rg_refused != 0 && u_commit.cm_range_ok_q && !u_commit.cm_fit_q);
  c_refuse_timeout :
  cover property (rg_refused != 0 && u_commit.cm_range_ok_q && u_commit.cm_fit_q);
  c_apply_send :
  cover property (rg_apply != 0 && u_commit.cm_cs_send_q);

  // MNT AND RESET
  c_mnt_refused_busy :
  cover property (psel && penable && pwrite && rg_mnt_busy && u_glb.gl_mnt_refuse);
  // Counted in reset, so this one is not disabled by it
  c_reset_pending :
  cover property (disable iff (1'b0) !rst_n && pending_past != 0);

endmodule

bind els_regs els_regs_chk u_chk (.*);
