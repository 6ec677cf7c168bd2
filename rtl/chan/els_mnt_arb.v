// Maintenance-slot arbiter: one op at a time from the power manager, training, MNT or the tracker.
module els_mnt_arb (
    clk,
    rst_n,
    pm_block,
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
    tr_res_timeout,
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
    dt_res_fail,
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
    sq_mt_end,
    rp_cmp_valid,
    rp_cmp_fail,
    rp_cpl_status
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
  localparam integer SHORT_LEN_INT = PAT_SHORT_LEN - 1;
  localparam [LEN_W-1:0] TRAIN_LEN = TRAIN_LEN_INT[LEN_W-1:0];
  localparam [LEN_W-1:0] SHORT_LEN = SHORT_LEN_INT[LEN_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [CS_PER_CH-1:0] pm_block;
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
  input wire tr_op_short;
  input wire [STROBE_W-1:0] tr_op_strobe;
  input wire [DESKEW_BUS_W-1:0] tr_op_deskew;
  output wire tr_res_valid;
  output wire [DQ_BITS-1:0] tr_res_fail;
  output wire tr_res_timeout;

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
  output wire dt_res_fail;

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

  // COMPLETIONS
  input wire sq_mt_end;
  input wire rp_cmp_valid;
  input wire [DQ_BITS-1:0] rp_cmp_fail;
  input wire [CPL_W-1:0] rp_cpl_status;

  reg [1:0] ma_state_q;
  reg [OWNER_W-1:0] ma_owner_q;
  reg ma_pat_q;
  reg ma_pm_done_q;
  reg ma_mt_done_q;
  reg ma_tr_res_q;
  reg [DQ_BITS-1:0] ma_tr_fail_q;
  reg ma_tr_timeout_q;
  reg ma_dt_res_q;
  reg ma_dt_fail_q;

  // REQUESTS
  // A requester whose CS is blocked by the power manager waits with its request up, so it is
  // taken after the wake. The power manager's own ops are never blocked.
  wire pm_elig = pm_op_valid;
  wire tr_elig = tr_op_valid && !pm_block[tr_op_cs];
  wire mt_elig = mt_valid && !pm_block[mt_cs];
  wire dt_elig = dt_op_valid && !tr_lock && !pm_block[dt_op_cs];
  wire any_elig = pm_elig || tr_elig || mt_elig || dt_elig;
  wire [OWNER_W-1:0] winner = pm_elig ? OWN_PM : (tr_elig ? OWN_TR : (mt_elig ? OWN_MT : OWN_DT));
  wire winner_pat = (winner == OWN_TR) || (winner == OWN_DT);

  // SLOT FIELDS
  reg [OP_KIND_W-1:0] slot_kind;
  reg slot_cs;
  reg [TMPL_IDX_W-1:0] slot_tmpl;
  reg [LEN_W-1:0] slot_len;
  reg [STROBE_W-1:0] slot_strobe;
  reg [DESKEW_BUS_W-1:0] slot_deskew;

  always @(*) begin
    case (ma_owner_q)
      OWN_PM: begin
        slot_kind = pm_op_kind;
        slot_cs = pm_op_cs;
        slot_tmpl = pm_op_tmpl;
        slot_len = {LEN_W{1'b0}};
        slot_strobe = dt_strobe[pm_op_cs*STROBE_W+:STROBE_W];
        slot_deskew = dt_deskew[pm_op_cs*DESKEW_BUS_W+:DESKEW_BUS_W];
      end
      OWN_TR: begin
        slot_kind = OP_PAT;
        slot_cs = tr_op_cs;
        slot_tmpl = TMPL_PAT_RD;
        slot_len = tr_op_short ? SHORT_LEN : TRAIN_LEN;
        slot_strobe = tr_op_strobe;
        slot_deskew = tr_op_deskew;
      end
      OWN_MT: begin
        slot_kind = mt_kind;
        slot_cs = mt_cs;
        slot_tmpl = mt_tmpl;
        slot_len = {LEN_W{1'b0}};
        slot_strobe = dt_strobe[mt_cs*STROBE_W+:STROBE_W];
        slot_deskew = dt_deskew[mt_cs*DESKEW_BUS_W+:DESKEW_BUS_W];
      end
      default: begin
        slot_kind = OP_PAT;
        slot_cs = dt_op_cs;
        slot_tmpl = TMPL_PAT_RD;
        slot_len = SHORT_LEN;
        slot_strobe = dt_op_strobe;
        slot_deskew = dt_op_deskew;
      end
    endcase
  end

  // SLOT STATE
  // One op is in flight at a time, so a compare result or an op end always belongs to the owner.
  // An offer is withdrawn when its owner drops the request or the CS gets blocked before the
  // scheduler takes it, and a probe also when training takes the channel.
  reg owner_asks;
  always @(*) begin
    case (ma_owner_q)
      OWN_PM:  owner_asks = pm_op_valid;
      OWN_TR:  owner_asks = tr_op_valid;
      OWN_MT:  owner_asks = mt_valid;
      default: owner_asks = dt_op_valid && !tr_lock;
    endcase
  end

  wire slot_blocked = (ma_owner_q != OWN_PM) && pm_block[slot_cs];
  wire offer = (ma_state_q == MA_OFFER);
  wire withdraw = offer && (!owner_asks || slot_blocked);
  wire taken = offer && !withdraw && sc_mt_ready;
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
          if (any_elig) begin
            ma_state_q <= MA_OFFER;
            ma_owner_q <= winner;
            ma_pat_q   <= winner_pat;
          end
        end
        MA_OFFER: begin
          if (withdraw) begin
            ma_state_q <= MA_IDLE;
          end else if (sc_mt_ready) begin
            ma_state_q <= MA_RUN;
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

  // RESULTS
  // A cut pattern read compared only part of its bytes, so every DQ counts as failed.
  wire cmp_bad = (rp_cpl_status != CPL_OK);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ma_pm_done_q <= 1'b0;
      ma_mt_done_q <= 1'b0;
      ma_tr_res_q <= 1'b0;
      ma_tr_fail_q <= {DQ_BITS{1'b0}};
      ma_tr_timeout_q <= 1'b0;
      ma_dt_res_q <= 1'b0;
      ma_dt_fail_q <= 1'b0;
    end else begin
      ma_pm_done_q <= reg_end && (ma_owner_q == OWN_PM);
      ma_mt_done_q <= reg_end && (ma_owner_q == OWN_MT);
      ma_tr_res_q  <= pat_end && (ma_owner_q == OWN_TR);
      ma_dt_res_q  <= pat_end && (ma_owner_q == OWN_DT);
      if (pat_end) begin
        ma_tr_fail_q <= rp_cmp_fail | {DQ_BITS{cmp_bad}};
        ma_tr_timeout_q <= (rp_cpl_status == CPL_TIMEOUT);
        ma_dt_fail_q <= (|rp_cmp_fail) || cmp_bad;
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
  assign tr_res_timeout = ma_tr_timeout_q;
  assign dt_res_valid = ma_dt_res_q;
  assign dt_res_fail = ma_dt_fail_q;

  assign ma_valid = offer && !withdraw;
  assign ma_kind = slot_kind;
  assign ma_cs = slot_cs;
  assign ma_tmpl = slot_tmpl;
  assign ma_len = slot_len;
  assign ma_dest = ma_pat_q ? DEST_CMP : DEST_NONE;
  assign ma_strobe = slot_strobe;
  assign ma_deskew = slot_deskew;
  assign ma_busy = (ma_state_q != MA_IDLE);

endmodule
