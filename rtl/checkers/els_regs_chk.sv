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
    rg_wr_hold,
    sp_wr_open,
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
    rg_train,
    tr_busy,
    cm_wake_req,
    cm_wake_verify,
    cm_sw_req,
    pm_close,
    pm_ack,
    prdata,
    pslverr,
    rg_mapped,
    rg_rd_mapped,
    rg_in_pd_tab,
    rg_rd_in_pd_tab,
    rg_trk_acq_len,
    rg_trk_acq_pos_shift,
    rg_trk_acq_thresh,
    rg_trk_acq_run,
    rg_trk_acq_settle,
    rg_trk_acq_starve,
    rg_trk_sleep_cap,
    rg_allow_share,
    dt_kref_e,
    dt_kref_l,
    dt_kref_ok,
    dt_offset,
    dt_acq,
    ma_allow_level
);

  `include "els_defs.vh"
  `include "els_regmap.vh"

  localparam integer OFFSET_W = 16;

  // ACQUISITION AND ALLOWANCE LAYOUT, AS SPECIFIED
  localparam logic [13:0] ACQ_BASE = 14'hC80;
  localparam logic [13:0] ALLOW_BASE = 14'hCC0;
  localparam logic [31:0] ACQ_WRITABLE = 32'h0FFF_FF1F;
  // Reset values come from the map, so a retuned default needs no change here
  localparam logic [31:0] ACQ_RESET = RST_TRK_ACQ;
  localparam logic [31:0] LIMIT_WRITABLE = 32'h000F_0FFF;
  localparam logic [31:0] LIMIT_RESET = RST_TRK_LIMIT;
  localparam logic [31:0] ALLOW_WRITABLE = 32'h0000_00FF;
  localparam logic [31:0] ALLOW_RESET = RST_TRK_ALLOW;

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
  input logic [NUM_CH-1:0] rg_wr_hold;
  input logic [NUM_CH-1:0] sp_wr_open;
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
  input logic [NUM_CS-1:0] rg_train;
  input logic [NUM_CS-1:0] tr_busy;
  input logic [NUM_CS-1:0] cm_wake_req;
  input logic [NUM_CS-1:0] cm_wake_verify;
  input logic [NUM_CH-1:0] cm_sw_req;
  input logic pm_close;
  input logic pm_ack;
  input logic [APB_DATA_W-1:0] prdata;
  input logic pslverr;
  input logic rg_mapped;
  input logic rg_rd_mapped;
  input logic rg_in_pd_tab;
  input logic rg_rd_in_pd_tab;
  input logic [NUM_CS*TRK_ACQ_LEN_W-1:0] rg_trk_acq_len;
  input logic [NUM_CS*TRK_POS_SHIFT_W-1:0] rg_trk_acq_pos_shift;
  input logic [NUM_CS*TRK_ACQ_THRESH_W-1:0] rg_trk_acq_thresh;
  input logic [NUM_CS*TRK_ACQ_RUN_W-1:0] rg_trk_acq_run;
  input logic [NUM_CS*TRK_ACQ_SETTLE_W-1:0] rg_trk_acq_settle;
  input logic [NUM_CS*TRK_ACQ_STARVE_W-1:0] rg_trk_acq_starve;
  input logic [NUM_CS*TRK_SLEEP_CAP_W-1:0] rg_trk_sleep_cap;
  input logic [NUM_CH*ALLOW_SHARE_W-1:0] rg_allow_share;
  input logic [NUM_CS*EDGE_FX_W-1:0] dt_kref_e;
  input logic [NUM_CS*EDGE_FX_W-1:0] dt_kref_l;
  input logic [NUM_CS*2-1:0] dt_kref_ok;
  input logic [NUM_CS*OFFSET_W-1:0] dt_offset;
  input logic [NUM_CS-1:0] dt_acq;
  input logic [NUM_CH*ALLOW_LEVEL_W-1:0] ma_allow_level;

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

  // TRAIN.START HELD UNTIL THE ENGINE HAS TAKEN AND ENDED ITS TRAINING
  // A start in a sleep cycle waits in the engine outside tr_busy until the wake has ended
  logic [NUM_CS-1:0] start_in_sleep_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_in_sleep_q <= '0;
    end else begin
      start_in_sleep_q <= (start_in_sleep_q & ~(tr_busy & {NUM_CS{!pm_close}})) |
          (rg_tr_start & {NUM_CS{pm_close}});
    end
  end

  generate
    for (cs = 0; cs < NUM_CS; cs = cs + 1) begin : g_train
      a_train_start_sets :
      assert property (rg_tr_start[cs] |=> rg_train[cs]);
      a_train_held_busy :
      assert property (rg_train[cs] && tr_busy[cs] |=> rg_train[cs]);
      a_train_held_sleep :
      assert property (start_in_sleep_q[cs] |-> rg_train[cs]);
    end
  endgenerate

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
      a_wr_hold_outside_sleep :
      assert property ($rose(rg_wr_hold[ch]) |-> $past(!pm_close && !pm_ack));
      c_hold_let_go :
      cover property ($fell(rg_hold[ch]) && pm_close && rg_pending != 0);

      // New write chunks stop first, and the hold waits until the started ones are queued
      a_hold_in_wr_hold :
      assert property (rg_hold[ch] |-> rg_wr_hold[ch]);
      a_hold_after_chunks :
      assert property ($rose(rg_hold[ch]) |-> $past(rg_wr_hold[ch] && !sp_wr_open[ch]));
      a_wr_hold_ends_with_hold :
      assert property ($fell(rg_wr_hold[ch]) |-> $past(rg_hold[ch] || pm_close));
      c_hold_waits_for_chunks :
      cover property (rg_wr_hold[ch] && !rg_hold[ch] && sp_wr_open[ch] ##1 !sp_wr_open[ch] ##1
                      rg_hold[ch]);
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

  // TRACKER ACQUISITION, REFERENCE, ESTIMATE AND ALLOWANCE REGISTERS
  // A model of the writable words follows the completed APB writes. A read returns the model,
  // or the tracker's and arbiter's state in the cycle the read data is taken, and a reserved
  // word reads 0. The configuration outputs always equal the model.
  function automatic logic [KREF_W-1:0] held_ref(logic signed [EDGE_FX_W-1:0] value);
    if (value > EDGE_FX_W'(2047)) return 12'h7FF;
    if (value < -EDGE_FX_W'(2048)) return 12'h800;
    return value[KREF_W-1:0];
  endfunction

  // The read side decodes the address held since the setup phase
  a_read_decode_held :
  assert property (psel && penable && !pwrite |->
                   rg_rd_mapped == rg_mapped && rg_rd_in_pd_tab == rg_in_pd_tab);

  wire wr_done = psel && penable && pwrite && pready && !pslverr;
  wire rd_done = psel && penable && !pwrite && pready;
  wire [31:0] lanes = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  wire in_acq = paddr >= ACQ_BASE && paddr < ALLOW_BASE;
  wire in_allow = paddr >= ALLOW_BASE && paddr < ALLOW_BASE + 14'h8;
  wire in_tset_reserved = paddr >= 14'h800 && paddr < 14'h900 && paddr[4:3] == 2'b11;
  wire [CS_IDX_W-1:0] acq_cs = paddr[5:4];
  wire [1:0] acq_word = paddr[3:2];
  wire allow_ch = paddr[2];

  logic [NUM_CS*32-1:0] acq_model_q;
  logic [NUM_CS*32-1:0] limit_model_q;
  logic [NUM_CH*32-1:0] allow_model_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_model_q   <= {NUM_CS{ACQ_RESET}};
      limit_model_q <= {NUM_CS{LIMIT_RESET}};
      allow_model_q <= {NUM_CH{ALLOW_RESET}};
    end else if (wr_done && in_acq && acq_word == 2'd0) begin
      acq_model_q[acq_cs*32+:32] <= (acq_model_q[acq_cs*32+:32] & ~(lanes & ACQ_WRITABLE)) |
          (pwdata & lanes & ACQ_WRITABLE);
    end else if (wr_done && in_acq && acq_word == 2'd3) begin
      limit_model_q[acq_cs*32+:32] <= (limit_model_q[acq_cs*32+:32] &
          ~(lanes & LIMIT_WRITABLE)) | (pwdata & lanes & LIMIT_WRITABLE);
    end else if (wr_done && in_allow) begin
      allow_model_q[allow_ch*32+:32] <= (allow_model_q[allow_ch*32+:32] &
          ~(lanes & ALLOW_WRITABLE)) | (pwdata & lanes & ALLOW_WRITABLE);
    end
  end

  logic [31:0] read_expect;
  logic read_checked;
  always_comb begin
    read_expect  = '0;
    read_checked = 1'b1;
    if (in_acq) begin
      case (acq_word)
        2'd0: read_expect = acq_model_q[acq_cs*32+:32];
        2'd1: begin
          read_expect[11:0] = held_ref(dt_kref_e[acq_cs*EDGE_FX_W+:EDGE_FX_W]);
          read_expect[27:16] = held_ref(dt_kref_l[acq_cs*EDGE_FX_W+:EDGE_FX_W]);
          read_expect[30] = dt_kref_ok[acq_cs*2];
          read_expect[31] = dt_kref_ok[acq_cs*2+1];
        end
        2'd2: begin
          read_expect[15:0] = dt_offset[acq_cs*OFFSET_W+:OFFSET_W];
          read_expect[16]   = dt_acq[acq_cs];
        end
        2'd3: read_expect = limit_model_q[acq_cs*32+:32];
      endcase
    end else if (in_allow) begin
      read_expect = allow_model_q[allow_ch*32+:32];
      read_expect[31:16] = ma_allow_level[allow_ch*ALLOW_LEVEL_W+:ALLOW_LEVEL_W];
    end else if (!in_tset_reserved) begin
      read_checked = 1'b0;
    end
  end

  // Read data is taken in the first access cycle and shown in the next
  logic [31:0] read_expect_q;
  logic read_checked_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_expect_q  <= '0;
      read_checked_q <= 1'b0;
    end else begin
      read_expect_q  <= read_expect;
      read_checked_q <= read_checked;
    end
  end

  a_trk_read :
  assert property (rd_done && read_checked_q |-> prdata == read_expect_q && !pslverr);
  a_trk_write_ok :
  assert property (psel && penable && pwrite && pready && (in_acq || in_allow) |-> !pslverr);

  generate
    for (cs = 0; cs < NUM_CS; cs = cs + 1) begin : g_acq
      a_acq_fields :
      assert property (
        rg_trk_acq_len[cs*TRK_ACQ_LEN_W+:TRK_ACQ_LEN_W] == acq_model_q[cs*32+:5] &&
        rg_trk_acq_pos_shift[cs*TRK_POS_SHIFT_W+:TRK_POS_SHIFT_W] == acq_model_q[cs*32+8+:4] &&
        rg_trk_acq_thresh[cs*TRK_ACQ_THRESH_W+:TRK_ACQ_THRESH_W] == acq_model_q[cs*32+12+:8] &&
        rg_trk_acq_run[cs*TRK_ACQ_RUN_W+:TRK_ACQ_RUN_W] == acq_model_q[cs*32+20+:4] &&
        rg_trk_acq_settle[cs*TRK_ACQ_SETTLE_W+:TRK_ACQ_SETTLE_W] == acq_model_q[cs*32+24+:4]);
      a_limit_fields :
      assert property (
        rg_trk_acq_starve[cs*TRK_ACQ_STARVE_W+:TRK_ACQ_STARVE_W] == limit_model_q[cs*32+:12] &&
        rg_trk_sleep_cap[cs*TRK_SLEEP_CAP_W+:TRK_SLEEP_CAP_W] == limit_model_q[cs*32+16+:4]);
    end
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_allow
      a_allow_share :
      assert property (rg_allow_share[ch*ALLOW_SHARE_W+:ALLOW_SHARE_W] == allow_model_q[ch*32+:8]);
    end
  endgenerate

  c_acq_write :
  cover property (wr_done && in_acq && acq_word == 2'd0 && pstrb != 4'hF && pstrb != 4'h0);
  c_limit_write :
  cover property (wr_done && in_acq && acq_word == 2'd3 && (pwdata & ~LIMIT_WRITABLE) != '0);
  c_allow_read :
  cover property (rd_done && read_checked_q && read_expect_q[31:16] != 0);
  c_ref_held :
  cover property (rd_done && in_acq && acq_word == 2'd1 &&
                  (read_expect_q[11:0] == 12'h7FF || read_expect_q[11:0] == 12'h800));
  c_reserved_read :
  cover property (rd_done && in_tset_reserved);

endmodule

bind els_regs els_regs_chk u_chk (.*);
