// Maintenance-slot arbiter: one op at a time from the power manager, training, MNT or the tracker.
module els_mnt_arb (
    clk,
    rst_n,
    cfg_allow_share,
    cfg_en,
    cfg_lat,
    cfg_ck_div,
    cfg_cs_max,
    cfg_hmin,
    pm_block,
    pm_close,
    tr_lock,
    dt_strobe,
    dt_deskew,
    pm_op_valid,
    pm_op_ready,
    pm_op_kind,
    pm_op_cs,
    pm_op_tmpl,
    pm_op_done,
    tr_op_valid,
    tr_op_ready,
    tr_op_cs,
    tr_op_short,
    tr_op_strobe,
    tr_op_deskew,
    tr_res_valid,
    tr_res_fail,
    tr_res_pass,
    tr_res_timeout,
    tr_res_bad,
    mt_valid,
    mt_ready,
    mt_kind,
    mt_cs,
    mt_tmpl,
    mt_done,
    dt_op_valid,
    dt_op_ready,
    dt_op_cs,
    dt_op_strobe,
    dt_op_deskew,
    dt_res_valid,
    dt_res_pass,
    dt_res_bad,
    ma_valid,
    sc_mt_ready,
    ma_kind,
    ma_cs,
    ma_tmpl,
    ma_len,
    ma_dest,
    ma_strobe,
    ma_deskew,
    ma_busy,
    ma_hold,
    ma_cs_max,
    ma_allow_level,
    sq_idle,
    sq_burst_open,
    sq_mt_end,
    rp_cmp_valid,
    rp_cmp_fail,
    rp_cmp_pass,
    rp_cpl_status,
    phy_cs_n,
    phy_ck_en,
    phy_rx_valid
);

  `include "els_defs.vh"

  localparam integer OWNER_W = 2;
  localparam [1:0] OWN_PM = 2'd0;
  localparam [1:0] OWN_TR = 2'd1;
  localparam [1:0] OWN_MT = 2'd2;
  localparam [1:0] OWN_DT = 2'd3;

  localparam [1:0] MA_IDLE = 2'd0;
  localparam [1:0] MA_OFFER = 2'd1;
  localparam [1:0] MA_RUN = 2'd2;

  localparam integer TRAIN_LEN_INT = PAT_TRAIN_LEN - 1;
  localparam integer PROBE_LEN_INT = PAT_PROBE_LEN - 1;
  localparam [LEN_W-1:0] TRAIN_LEN = TRAIN_LEN_INT[LEN_W-1:0];
  localparam [LEN_W-1:0] PROBE_LEN = PROBE_LEN_INT[LEN_W-1:0];

  input wire clk;
  input wire rst_n;

  // CONFIGURATION FOR THE PROBE ALLOWANCE
  input wire [ALLOW_SHARE_W-1:0] cfg_allow_share;
  input wire [CS_PER_CH-1:0] cfg_en;
  input wire [CS_PER_CH*LAT_W-1:0] cfg_lat;
  input wire [CS_PER_CH-1:0] cfg_ck_div;  // ratio the sequencer uses
  input wire [CS_PER_CH*CS_MAX_W-1:0] cfg_cs_max;
  input wire [CS_PER_CH*CS_HMIN_W-1:0] cfg_hmin;

  input wire [CS_PER_CH-1:0] pm_block;
  input wire pm_close;  // sleep entry or exit in progress, no tracker probes
  input wire tr_lock;  // training owns the channel, so no probe
  input wire [CS_PER_CH*STROBE_W-1:0] dt_strobe;
  input wire [CS_PER_CH*DESKEW_BUS_W-1:0] dt_deskew;

  // POWER MANAGER
  input wire pm_op_valid;
  output wire pm_op_ready;
  input wire [OP_KIND_W-1:0] pm_op_kind;
  input wire pm_op_cs;
  input wire [TMPL_IDX_W-1:0] pm_op_tmpl;
  output wire pm_op_done;

  // TRAINING
  input wire tr_op_valid;
  output wire tr_op_ready;
  input wire tr_op_cs;
  input wire tr_op_short;  // verify read of PAT_PROBE_LEN bytes
  input wire [STROBE_W-1:0] tr_op_strobe;
  input wire [DESKEW_BUS_W-1:0] tr_op_deskew;
  output wire tr_res_valid;
  output wire [DQ_BITS-1:0] tr_res_fail;
  output wire [DQ_BITS*PASS_CNT_W-1:0] tr_res_pass;
  output wire tr_res_timeout;
  output wire tr_res_bad;  // cut or timed out

  // REGISTER MNT
  input wire mt_valid;
  output wire mt_ready;
  input wire [OP_KIND_W-1:0] mt_kind;
  input wire mt_cs;
  input wire [TMPL_IDX_W-1:0] mt_tmpl;
  output wire mt_done;

  // TRACKER PROBES
  input wire dt_op_valid;
  output wire dt_op_ready;
  input wire dt_op_cs;
  input wire [STROBE_W-1:0] dt_op_strobe;
  input wire [DESKEW_BUS_W-1:0] dt_op_deskew;
  output wire dt_res_valid;
  output wire [DQ_BITS*PASS_CNT_W-1:0] dt_res_pass;
  output wire dt_res_bad;  // cut or timed out, so no reading

  // SCHEDULER SLOT
  output wire ma_valid;
  input wire sc_mt_ready;
  output wire [OP_KIND_W-1:0] ma_kind;
  output wire ma_cs;
  output wire [TMPL_IDX_W-1:0] ma_tmpl;
  output wire [LEN_W-1:0] ma_len;
  output wire [DEST_W-1:0] ma_dest;
  output wire [STROBE_W-1:0] ma_strobe;
  output wire [DESKEW_BUS_W-1:0] ma_deskew;
  output wire ma_busy;
  output wire ma_hold;  // keep traffic back until a waiting probe's burst boundary
  output wire [CS_PER_CH*CS_MAX_W-1:0] ma_cs_max;  // CS# limits for the sequencer
  output wire [ALLOW_LEVEL_W-1:0] ma_allow_level;
  input wire sq_idle;
  input wire sq_burst_open;

  // COMPLETIONS
  input wire sq_mt_end;
  input wire rp_cmp_valid;
  input wire [DQ_BITS-1:0] rp_cmp_fail;
  input wire [DQ_BITS*PASS_CNT_W-1:0] rp_cmp_pass;
  input wire [CPL_W-1:0] rp_cpl_status;

  // PHY PINS, FOR A PROBE'S CHANNEL TIME
  input wire [CS_PER_CH-1:0] phy_cs_n;
  input wire phy_ck_en;
  input wire phy_rx_valid;

  reg [1:0] ma_state_q;
  reg [OWNER_W-1:0] ma_owner_q;
  reg ma_pat_q;
  reg ma_pm_done_q;
  reg ma_mt_done_q;
  reg ma_tr_res_q;
  reg [DQ_BITS-1:0] ma_tr_fail_q;
  reg ma_tr_timeout_q;
  reg ma_dt_res_q;
  reg [DQ_BITS*PASS_CNT_W-1:0] ma_pass_q;
  reg ma_bad_q;

  // PROBE ALLOWANCE
  wire al_ok;
  wire [CS_MAX_W-1:0] al_probe_cs_max;

  els_mnt_allow u_allow (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_allow_share(cfg_allow_share),
      .cfg_en         (cfg_en),
      .cfg_lat        (cfg_lat),
      .cfg_ck_div     (cfg_ck_div),
      .cfg_cs_max     (cfg_cs_max),
      .cfg_hmin       (cfg_hmin),
      .al_cs          (dt_op_cs),
      .al_grant       (dt_op_ready),
      .al_ok          (al_ok),
      .al_probe_cs_max(al_probe_cs_max),
      .al_level       (ma_allow_level),
      .phy_cs_n       (phy_cs_n),
      .phy_ck_en      (phy_ck_en),
      .phy_rx_valid   (phy_rx_valid)
  );

  // REQUESTS
  // A requester whose CS is blocked by the power manager waits with its request up, so it is
  // taken after the wake. The power manager's own ops are never blocked. A probe waits with
  // its request up until the allowance pays for its bound, and is dropped from the cycle
  // pm_close rises, one cycle before the tracker withdraws it.
  wire dt_asks = dt_op_valid && !tr_lock && !pm_close;
  wire pm_elig = pm_op_valid;
  wire tr_elig = tr_op_valid && !pm_block[tr_op_cs];
  wire mt_elig = mt_valid && !pm_block[mt_cs];
  wire dt_elig = dt_asks && !pm_block[dt_op_cs] && al_ok;
  wire any_elig = pm_elig || tr_elig || mt_elig || dt_elig;
  wire [OWNER_W-1:0] winner = pm_elig ? OWN_PM : (tr_elig ? OWN_TR : (mt_elig ? OWN_MT : OWN_DT));
  wire winner_pat = (winner == OWN_TR) || (winner == OWN_DT);

  // SLOT FIELDS
  // The winner's fields are registered when the slot is offered, so nothing behind a requester
  // reaches the scheduler. Power-manager and MNT ops send no data, so the live codes they carry
  // need not follow a later move.
  reg [OP_KIND_W-1:0] win_kind;
  reg win_cs;
  reg [TMPL_IDX_W-1:0] win_tmpl;
  reg [LEN_W-1:0] win_len;
  reg [STROBE_W-1:0] win_strobe;
  reg [DESKEW_BUS_W-1:0] win_deskew;

  always @(*) begin
    case (winner)
      OWN_PM: begin
        win_kind = pm_op_kind;
        win_cs = pm_op_cs;
        win_tmpl = pm_op_tmpl;
        win_len = {LEN_W{1'b0}};
        win_strobe = dt_strobe[pm_op_cs*STROBE_W+:STROBE_W];
        win_deskew = dt_deskew[pm_op_cs*DESKEW_BUS_W+:DESKEW_BUS_W];
      end
      OWN_TR: begin
        win_kind = OP_PAT;
        win_cs = tr_op_cs;
        win_tmpl = TMPL_PAT_RD;
        win_len = tr_op_short ? PROBE_LEN : TRAIN_LEN;
        win_strobe = tr_op_strobe;
        win_deskew = tr_op_deskew;
      end
      OWN_MT: begin
        win_kind = mt_kind;
        win_cs = mt_cs;
        win_tmpl = mt_tmpl;
        win_len = {LEN_W{1'b0}};
        win_strobe = dt_strobe[mt_cs*STROBE_W+:STROBE_W];
        win_deskew = dt_deskew[mt_cs*DESKEW_BUS_W+:DESKEW_BUS_W];
      end
      default: begin
        win_kind = OP_PAT;
        win_cs = dt_op_cs;
        win_tmpl = TMPL_PAT_RD;
        win_len = PROBE_LEN;
        win_strobe = dt_op_strobe;
        win_deskew = dt_op_deskew;
      end
    endcase
  end

  reg [OP_KIND_W-1:0] ma_kind_q;
  reg ma_cs_q;
  reg [TMPL_IDX_W-1:0] ma_tmpl_q;
  reg [LEN_W-1:0] ma_len_q;
  reg [STROBE_W-1:0] ma_strobe_q;
  reg [DESKEW_BUS_W-1:0] ma_deskew_q;

  // SLOT STATE
  // One op is in flight at a time, so a compare result or an op end always belongs to the owner.
  // The offer follows its owner's request at once, because the tracker drops a waiting probe by
  // itself. A block of the CS, which the requesters see too, ends the offer one cycle later, so
  // an offer can still be taken in the first cycle of a block, ahead of the power manager's op.
  reg owner_asks;
  always @(*) begin
    case (ma_owner_q)
      OWN_PM:  owner_asks = pm_op_valid;
      OWN_TR:  owner_asks = tr_op_valid;
      OWN_MT:  owner_asks = mt_valid;
      default: owner_asks = dt_asks && al_ok;
    endcase
  end

  // A probe is shown to the scheduler only with the sequencer idle, so it never waits behind a
  // burst once taken. Until then traffic is held from the cycle the running burst can no longer
  // take a chained piece, so the boundary goes to the probe. The scheduler sees that a burst is
  // open one cycle late, hence the registered copy.
  reg ma_open_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ma_open_q <= 1'b0;
    end else begin
      ma_open_q <= sq_burst_open;
    end
  end

  wire slot_blocked = (ma_owner_q != OWN_PM) && pm_block[ma_cs_q];
  wire offer = (ma_state_q == MA_OFFER);
  wire dt_offer = offer && (ma_owner_q == OWN_DT) && owner_asks;
  wire shown = offer && owner_asks && ((ma_owner_q != OWN_DT) || sq_idle);
  wire taken = shown && sc_mt_ready;
  wire withdraw = offer && !taken && (!owner_asks || slot_blocked);
  wire start = (ma_state_q == MA_IDLE) && any_elig;
  wire run = (ma_state_q == MA_RUN);
  wire pat_end = run && ma_pat_q && rp_cmp_valid;
  wire reg_end = run && !ma_pat_q && sq_mt_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ma_state_q <= MA_IDLE;
      ma_owner_q <= OWN_PM;
      ma_pat_q   <= 1'b0;
    end else begin
      case (ma_state_q)
        MA_IDLE: begin
          if (start) begin
            ma_state_q <= MA_OFFER;
            ma_owner_q <= winner;
            ma_pat_q   <= winner_pat;
          end
        end
        MA_OFFER: begin
          if (taken) begin
            ma_state_q <= MA_RUN;
          end else if (withdraw) begin
            ma_state_q <= MA_IDLE;
          end
        end
        MA_RUN: begin
          if (pat_end || reg_end) begin
            ma_state_q <= MA_IDLE;
          end
        end
        default: ma_state_q <= MA_IDLE;
      endcase
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ma_kind_q <= {OP_KIND_W{1'b0}};
      ma_cs_q <= 1'b0;
      ma_tmpl_q <= {TMPL_IDX_W{1'b0}};
      ma_len_q <= {LEN_W{1'b0}};
      ma_strobe_q <= {STROBE_W{1'b0}};
      ma_deskew_q <= {DESKEW_BUS_W{1'b0}};
    end else if (start) begin
      ma_kind_q <= win_kind;
      ma_cs_q <= win_cs;
      ma_tmpl_q <= win_tmpl;
      ma_len_q <= win_len;
      ma_strobe_q <= win_strobe;
      ma_deskew_q <= win_deskew;
    end
  end

  // RESULTS
  // A cut pattern read compared only part of its bytes, so every DQ counts as failed and no
  // byte as matched.
  wire cmp_bad = (rp_cpl_status != CPL_OK);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ma_pm_done_q <= 1'b0;
      ma_mt_done_q <= 1'b0;
      ma_tr_res_q <= 1'b0;
      ma_tr_fail_q <= {DQ_BITS{1'b0}};
      ma_tr_timeout_q <= 1'b0;
      ma_dt_res_q <= 1'b0;
      ma_pass_q <= {(DQ_BITS * PASS_CNT_W) {1'b0}};
      ma_bad_q <= 1'b0;
    end else begin
      ma_pm_done_q <= reg_end && (ma_owner_q == OWN_PM);
      ma_mt_done_q <= reg_end && (ma_owner_q == OWN_MT);
      ma_tr_res_q  <= pat_end && (ma_owner_q == OWN_TR);
      ma_dt_res_q  <= pat_end && (ma_owner_q == OWN_DT);
      if (pat_end) begin
        ma_tr_fail_q <= rp_cmp_fail | {DQ_BITS{cmp_bad}};
        ma_tr_timeout_q <= (rp_cpl_status == CPL_TIMEOUT);
        ma_pass_q <= cmp_bad ? {(DQ_BITS * PASS_CNT_W) {1'b0}} : rp_cmp_pass;
        ma_bad_q <= cmp_bad;
      end
    end
  end

  // OUTPUTS
  assign pm_op_ready = taken && (ma_owner_q == OWN_PM);
  assign tr_op_ready = taken && (ma_owner_q == OWN_TR);
  assign mt_ready = taken && (ma_owner_q == OWN_MT);
  assign dt_op_ready = taken && (ma_owner_q == OWN_DT);
  assign pm_op_done = ma_pm_done_q;
  assign mt_done = ma_mt_done_q;
  assign tr_res_valid = ma_tr_res_q;
  assign tr_res_fail = ma_tr_fail_q;
  assign tr_res_pass = ma_pass_q;
  assign tr_res_timeout = ma_tr_timeout_q;
  assign tr_res_bad = ma_bad_q;
  assign dt_res_valid = ma_dt_res_q;
  assign dt_res_pass = ma_pass_q;
  assign dt_res_bad = ma_bad_q;

  assign ma_valid = shown;
  assign ma_kind = ma_kind_q;
  assign ma_cs = ma_cs_q;
  assign ma_tmpl = ma_tmpl_q;
  assign ma_len = ma_len_q;
  assign ma_dest = ma_pat_q ? DEST_CMP : DEST_NONE;
  assign ma_strobe = ma_strobe_q;
  assign ma_deskew = ma_deskew_q;
  assign ma_busy = (ma_state_q != MA_IDLE);
  assign ma_hold = dt_offer && !sq_idle && !(sq_burst_open && ma_open_q);
  assign ma_cs_max = (run && (ma_owner_q == OWN_DT)) ? {CS_PER_CH{al_probe_cs_max}} : cfg_cs_max;

endmodule
