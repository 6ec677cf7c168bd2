// Commit engine, with its wake, verify and ratio-switch steps, and maintenance-op port of the register block.
module els_regs_commit (
    clk,
    rst_n,
    cm_wr_en,
    cm_wr_cs,
    cm_wr_send,
    cm_pending,
    cm_send,
    cs_shadow_cfg,
    cs_active_map,
    cs_active_ck_div,
    cs_tr_busy,
    pm_close,
    pm_ack,
    pm_state,
    cs_live_valid,
    cm_wake_req,
    cm_wake_verify,
    pm_wake_done,
    cm_sw_req,
    cm_sw_cs,
    cm_sw_old_ratio,
    cm_sw_new_ratio,
    tr_sw_done,
    ts_valid,
    cm_sw_checked,
    cm_apply,
    cm_apply_cfg,
    cm_refused,
    cm_remap,
    mn_wr_en,
    mn_wr_cs,
    mn_wr_kind,
    mn_wr_tmpl,
    mn_cs,
    mn_kind,
    mn_tmpl,
    mn_busy,
    rg_hold,
    rg_wr_hold,
    sp_wr_open,
    ch_idle,
    rg_mt_valid,
    ch_mt_ready,
    rg_mt_kind,
    rg_mt_cs,
    rg_mt_tmpl,
    ch_mt_done
);

  `include "els_defs.vh"
  `include "els_regmap.vh"

  localparam integer CFG_WORDS = 5;  // BASE, CFG, TIMING, WAKE_PULSE, WAKE_TIME
  localparam integer CFG_VEC_W = CFG_WORDS * APB_DATA_W;
  localparam integer CFG_WORD = 1;
  localparam integer TIMING_WORD = 2;
  localparam integer WAKE_PULSE_WORD = 3;
  localparam integer PERIOD_W = CS_MAX_W;
  localparam integer REGION_LSB = AXI_ADDR_W - BASE_W;
  localparam integer MAP_W = BASE_W + SIZE_LG_W + 1;  // BASE, SIZE_LG, EN

  // COMMIT STATES
  localparam integer CM_STATE_W = 4;
  localparam [CM_STATE_W-1:0] CM_IDLE = 4'd0;
  localparam [CM_STATE_W-1:0] CM_CHK1 = 4'd1;
  localparam [CM_STATE_W-1:0] CM_CHK2 = 4'd2;
  localparam [CM_STATE_W-1:0] CM_CHK3 = 4'd3;
  localparam [CM_STATE_W-1:0] CM_HOLD = 4'd4;
  localparam [CM_STATE_W-1:0] CM_DRAIN = 4'd5;
  localparam [CM_STATE_W-1:0] CM_SEND = 4'd6;
  localparam [CM_STATE_W-1:0] CM_APPLY = 4'd7;
  localparam [CM_STATE_W-1:0] CM_WAIT = 4'd8;
  localparam [CM_STATE_W-1:0] CM_WAKE = 4'd9;
  localparam [CM_STATE_W-1:0] CM_SWITCH = 4'd10;
  localparam [CM_STATE_W-1:0] CM_CHECK = 4'd11;
  localparam [CM_STATE_W-1:0] CM_GATE = 4'd12;

  // MAINTENANCE PORT STATES
  localparam integer MT_STATE_W = 2;
  localparam [MT_STATE_W-1:0] MT_IDLE = 2'd0;
  localparam [MT_STATE_W-1:0] MT_ISSUE = 2'd1;
  localparam [MT_STATE_W-1:0] MT_WAIT = 2'd2;

  // RULE LIMITS
  localparam [LAT_W-1:0] LAT_MIN = 5'd3;
  localparam [LAT_W-1:0] LAT_MAX = 5'd16;
  localparam [WRAP_LG_W-1:0] WRAP_LG_MIN = 3'd4;
  localparam [PAGE_LG_W-1:0] PAGE_LG_MIN = 4'd7;
  localparam integer FIXED_OVERHEAD_INT = CA_PERIODS_MAX + TAIL_PERIODS;
  localparam [PERIOD_W-1:0] FIXED_OVERHEAD = FIXED_OVERHEAD_INT[PERIOD_W-1:0];

  input wire clk;
  input wire rst_n;

  // COMMIT REQUESTS
  input wire cm_wr_en;
  input wire [NUM_CS-1:0] cm_wr_cs;
  input wire [NUM_CS-1:0] cm_wr_send;
  output wire [NUM_CS-1:0] cm_pending;
  output wire [NUM_CS-1:0] cm_send;

  // SHADOW IN, ACTIVE OUT
  input wire [NUM_CS*CFG_VEC_W-1:0] cs_shadow_cfg;
  input wire [NUM_CS*MAP_W-1:0] cs_active_map;
  input wire [NUM_CS-1:0] cs_active_ck_div;
  output wire [NUM_CS-1:0] cm_apply;
  output wire [CFG_VEC_W-1:0] cm_apply_cfg;
  output wire [NUM_CS-1:0] cm_refused;
  output wire cm_remap;  // this apply moves the CS region or turns it on or off

  // TRAINING AND POWER STATE
  input wire [NUM_CS-1:0] cs_tr_busy;  // training or verify running or queued
  input wire pm_close;
  input wire pm_ack;
  input wire [NUM_CS*PWR_STATE_W-1:0] pm_state;

  // WAKE AND VERIFY ON ENABLE
  input wire [NUM_CS-1:0] cs_live_valid;
  output wire [NUM_CS-1:0] cm_wake_req;
  output wire [NUM_CS-1:0] cm_wake_verify;
  input wire [NUM_CS-1:0] pm_wake_done;

  // RATIO SWITCH PER CHANNEL
  output wire [NUM_CH-1:0] cm_sw_req;
  output wire [NUM_CH-1:0] cm_sw_cs;
  output wire [NUM_CH-1:0] cm_sw_old_ratio;
  output wire [NUM_CH-1:0] cm_sw_new_ratio;
  input wire [NUM_CH-1:0] tr_sw_done;
  input wire [TSET_NUM-1:0] ts_valid;
  output wire [NUM_CS-1:0] cm_sw_checked;  // the running switch verifies a stored set

  // MNT REGISTER
  input wire mn_wr_en;
  input wire [CS_IDX_W-1:0] mn_wr_cs;
  input wire [OP_KIND_W-1:0] mn_wr_kind;
  input wire [TMPL_IDX_W-1:0] mn_wr_tmpl;
  output wire [CS_IDX_W-1:0] mn_cs;
  output wire [OP_KIND_W-1:0] mn_kind;
  output wire [TMPL_IDX_W-1:0] mn_tmpl;
  output wire mn_busy;

  // CHANNEL SIDE
  output wire [NUM_CH-1:0] rg_hold;
  output wire [NUM_CH-1:0] rg_wr_hold;  // no new write chunk of the channel starts its data
  input wire [NUM_CH-1:0] sp_wr_open;  // write chunks started and not yet queued
  input wire [NUM_CH-1:0] ch_idle;
  output wire [NUM_CH-1:0] rg_mt_valid;
  input wire [NUM_CH-1:0] ch_mt_ready;
  output wire [NUM_CH*OP_KIND_W-1:0] rg_mt_kind;
  output wire [NUM_CH-1:0] rg_mt_cs;
  output wire [NUM_CH*TMPL_IDX_W-1:0] rg_mt_tmpl;
  input wire [NUM_CH-1:0] ch_mt_done;

  reg [CM_STATE_W-1:0] cm_state_q;
  reg [NUM_CS-1:0] cm_pending_q;
  reg [NUM_CS-1:0] cm_send_q;
  reg [CS_IDX_W-1:0] cm_cs_q;
  reg cm_cs_send_q;
  reg [CFG_VEC_W-1:0] cm_cfg_q;
  reg [PERIOD_W-1:0] cm_periods_q;
  reg [PERIOD_W-1:0] cm_overhead_q;
  reg cm_range_ok_q;
  reg cm_fit_q;
  reg [PERIOD_W-1:0] cm_room_q;
  reg [NUM_CH-1:0] cm_hold_q;
  reg [NUM_CH-1:0] cm_wr_hold_q;
  reg cm_remap_q;
  reg cm_switch_q;  // the apply changes the ratio of a CS that stays enabled
  reg cm_enable_q;  // the apply turns the CS on
  reg cm_sw_set_q;  // the set of the new ratio was VALID when the switch started
  reg cm_old_ratio_q;

  reg [MT_STATE_W-1:0] mt_state_q;
  reg mt_owner_cm_q;  // op belongs to the commit engine
  reg mt_ch_q;
  reg [NUM_CH-1:0] mt_valid_q;
  reg [OP_KIND_W-1:0] mt_kind_q;
  reg mt_cs_q;
  reg [TMPL_IDX_W-1:0] mt_tmpl_q;

  reg [CS_IDX_W-1:0] mn_cs_q;
  reg [OP_KIND_W-1:0] mn_kind_q;
  reg [TMPL_IDX_W-1:0] mn_tmpl_q;
  reg mn_busy_q;
  reg mn_wait_q;  // written but not yet issued

  // LOWEST PENDING CS
  reg [CS_IDX_W-1:0] cm_pick;
  integer idx;
  always @(*) begin
    cm_pick = {CS_IDX_W{1'b0}};
    for (idx = NUM_CS - 1; idx >= 0; idx = idx - 1) begin
      if (cm_pending_q[idx]) begin
        cm_pick = idx[CS_IDX_W-1:0];
      end
    end
  end

  // CHECKED FIELDS OF THE SNAPSHOT
  localparam integer CFG_OFS = CFG_WORD * APB_DATA_W;
  localparam integer TIM_OFS = TIMING_WORD * APB_DATA_W;
  localparam integer WAKE_PULSE_OFS = WAKE_PULSE_WORD * APB_DATA_W;
  wire [LAT_W-1:0] cm_lat = cm_cfg_q[CFG_OFS+CFG_LAT_LSB+:LAT_W];
  wire [WRAP_LG_W-1:0] cm_wrap_lg = cm_cfg_q[CFG_OFS+CFG_WRAP_LG_LSB+:WRAP_LG_W];
  wire [PAGE_LG_W-1:0] cm_page_lg = cm_cfg_q[CFG_OFS+CFG_PAGE_LG_LSB+:PAGE_LG_W];
  wire cm_ck_div = cm_cfg_q[CFG_OFS+CFG_CK_DIV];
  wire [CS_MAX_W-1:0] cm_cs_max = cm_cfg_q[TIM_OFS+TIM_CS_MAX_LSB+:CS_MAX_W];
  wire [TIMEOUT_W-1:0] cm_timeout = cm_cfg_q[TIM_OFS+TIM_TIMEOUT_LSB+:TIMEOUT_W];
  wire [WAKE_PULSE_W-1:0] cm_wake_pulse = cm_cfg_q[WAKE_PULSE_OFS+:WAKE_PULSE_W];

  // ADDRESS MAP OF THE SNAPSHOT AGAINST THE ACTIVE ONE
  // Only this engine writes the active copy, so a difference found here still holds at apply.
  wire [MAP_W-1:0] cm_map_new = {
    cm_cfg_q[REGION_LSB+:BASE_W],
    cm_cfg_q[CFG_OFS+CFG_SIZE_LG_LSB+:SIZE_LG_W],
    cm_cfg_q[CFG_OFS+CFG_EN]
  };
  wire [MAP_W-1:0] cm_map_old = cs_active_map[cm_cs_q*MAP_W+:MAP_W];
  wire cm_new_en = cm_cfg_q[CFG_OFS+CFG_EN];
  wire cm_old_en = cm_map_old[0];
  wire cm_old_ck_div = cs_active_ck_div[cm_cs_q];
  wire [PWR_STATE_W-1:0] cm_pm_state = pm_state[cm_cs_q*PWR_STATE_W+:PWR_STATE_W];

  // The CS is taken only while it neither trains nor sleeps, and a sleep cycle runs from
  // pm_close rising to pwr_ack falling. A wake time after an MNT wake is not waited for,
  // because the power manager holds every op of the CS until it has passed.
  wire cm_cs_free = ~cs_tr_busy[cm_cs_q] & ~pm_close & ~pm_ack;
  wire cm_need_wake = cm_new_en & ~cm_old_en & (cm_pm_state == PS_ASLEEP);

  // A ratio switch also waits out a wake or entry of its CS, since its verify needs the device
  wire cm_cs_ready = cm_cs_free & (~cm_switch_q |
      ((cm_pm_state != PS_ENTER) & (cm_pm_state != PS_WAKING)));

  // Valid codes of a CS being enabled are verified before its first traffic op. A switch
  // verifies anyway, so it takes the place of this check.
  wire cm_need_check = cm_enable_q & ~cm_switch_q & cs_live_valid[cm_cs_q];

  // SLEEP CROSSINGS
  // Traffic held behind a commit keeps the entry from draining, so a commit that has changed
  // nothing yet lets go of its hold when pm_close rises and starts again after the wake. A
  // commit past its drain applies before the entry ops, so only an entry under way stops it.
  reg cm_entering;  // some CS is taking its sleep template
  integer state_idx;
  always @(*) begin
    cm_entering = 1'b0;
    for (state_idx = 0; state_idx < NUM_CS; state_idx = state_idx + 1) begin
      if (pm_state[state_idx*PWR_STATE_W+:PWR_STATE_W] == PS_ENTER) begin
        cm_entering = 1'b1;
      end
    end
  end

  wire cm_apply_ok = ~cs_tr_busy[cm_cs_q] & ~pm_ack & ~cm_entering;
  wire cm_wake_undone = pm_close & (cm_pm_state == PS_ASLEEP);

  // An enable check not yet taken cannot start in this sleep cycle. The entry puts the newly
  // enabled CS to sleep and its wake verifies it, so the commit ends without its own check.
  wire cm_check_skip = (cm_state_q == CM_CHECK) & pm_close & (cm_pm_state == PS_AWAKE) &
      ~pm_wake_done[cm_cs_q];

  // The rules are checked on a snapshot before the channel is held, so a refused
  // commit neither stalls traffic nor sends the configuration template. The
  // snapshot is what gets applied, because firmware may rewrite the shadow meanwhile.

  // STAGE 1: PERIODS UNDER THE LIMIT, OVERHEAD, RANGES
  wire [PERIOD_W-1:0] cm_periods_s1 = cm_cs_max >> (cm_ck_div ? 2'd2 : 2'd1);
  wire [PERIOD_W-1:0] cm_overhead_s1 = FIXED_OVERHEAD + {{(PERIOD_W - LAT_W - 1) {1'b0}}, cm_lat, 1'b0};
  // A wake pulse holds CS# low too and must stay under the limit
  wire cm_wake_ok_s1 = ({{(WAKE_PULSE_W - CS_MAX_W) {1'b0}}, cm_cs_max} > cm_wake_pulse);
  wire cm_range_ok_s1 = (cm_lat >= LAT_MIN) && (cm_lat <= LAT_MAX) &&
      (cm_wrap_lg >= WRAP_LG_MIN) && (cm_page_lg >= PAGE_LG_MIN) &&
      (cm_timeout != {TIMEOUT_W{1'b0}}) && cm_wake_ok_s1;

  // STAGE 2: ONE DATA PERIOD MUST FIT
  wire cm_fit_s2 = (cm_periods_q > cm_overhead_q);
  wire [PERIOD_W-1:0] cm_room_s2 = cm_periods_q - cm_overhead_q;

  // STAGE 3: TIMEOUT WITHIN THE DATA TIME OF A LIMIT-SIZED PIECE
  wire cm_ok_s3 = cm_range_ok_q & cm_fit_q &
      ({{(PERIOD_W - TIMEOUT_W) {1'b0}}, cm_timeout} <= cm_room_q);

  wire cm_ch = cm_cs_q[CS_IDX_W-1];
  wire mt_idle = (mt_state_q == MT_IDLE) & ~mn_wait_q;
  wire mt_fin = ((mt_state_q == MT_ISSUE) & ch_mt_ready[mt_ch_q] | (mt_state_q == MT_WAIT)) &
      ch_mt_done[mt_ch_q];
  wire cm_refuse = (cm_state_q == CM_CHK3) & ~cm_ok_s3;
  wire cm_do_apply = (cm_state_q == CM_APPLY) & ch_idle[cm_ch] & cm_apply_ok;
  wire cm_sw_done = (cm_state_q == CM_SWITCH) & tr_sw_done[cm_ch];
  wire cm_check_done = (cm_state_q == CM_CHECK) & pm_wake_done[cm_cs_q];
  wire cm_finish = (cm_do_apply & ~cm_switch_q & ~cm_need_check) | cm_sw_done | cm_check_done |
      cm_check_skip;
  wire [NUM_CS-1:0] cm_cs_onehot = {{(NUM_CS - 1) {1'b0}}, 1'b1} << cm_cs_q;
  wire [NUM_CS-1:0] cm_clear = (cm_refuse | cm_finish) ? cm_cs_onehot : {NUM_CS{1'b0}};
  wire [NUM_CS-1:0] cm_set = cm_wr_en ? cm_wr_cs : {NUM_CS{1'b0}};

  // COMMIT ENGINE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cm_state_q <= CM_IDLE;
      cm_pending_q <= {NUM_CS{1'b0}};
      cm_send_q <= {NUM_CS{1'b0}};
      cm_cs_q <= {CS_IDX_W{1'b0}};
      cm_cs_send_q <= 1'b0;
      cm_cfg_q <= {CFG_VEC_W{1'b0}};
      cm_periods_q <= {PERIOD_W{1'b0}};
      cm_overhead_q <= {PERIOD_W{1'b0}};
      cm_range_ok_q <= 1'b0;
      cm_fit_q <= 1'b0;
      cm_room_q <= {PERIOD_W{1'b0}};
      cm_hold_q <= {NUM_CH{1'b0}};
      cm_wr_hold_q <= {NUM_CH{1'b0}};
      cm_remap_q <= 1'b0;
      cm_switch_q <= 1'b0;
      cm_enable_q <= 1'b0;
      cm_sw_set_q <= 1'b0;
      cm_old_ratio_q <= 1'b0;
    end else begin
      cm_pending_q <= (cm_pending_q & ~cm_clear) | cm_set;
      cm_send_q <= (cm_send_q & ~cm_clear) | (cm_set & cm_wr_send);

      case (cm_state_q)
        CM_IDLE: begin
          if (|cm_pending_q) begin
            cm_cs_q <= cm_pick;
            cm_cs_send_q <= cm_send_q[cm_pick];
            cm_cfg_q <= cs_shadow_cfg[cm_pick*CFG_VEC_W+:CFG_VEC_W];
            cm_state_q <= CM_CHK1;
          end
        end
        CM_CHK1: begin
          cm_periods_q <= cm_periods_s1;
          cm_overhead_q <= cm_overhead_s1;
          cm_range_ok_q <= cm_range_ok_s1;
          cm_remap_q <= (cm_map_new != cm_map_old);
          // Firmware-written codes are taken as they are, so a ratio change switches sets only
          // from tracked codes or onto a VALID set of the new ratio
          cm_switch_q <= cm_new_en & (cm_ck_div != cm_old_ck_div) &
              (cs_live_valid[cm_cs_q] | ts_valid[{cm_cs_q, cm_ck_div}]);
          cm_enable_q <= cm_new_en & ~cm_old_en;
          cm_old_ratio_q <= cm_old_ck_div;
          cm_state_q <= CM_CHK2;
        end
        CM_CHK2: begin
          cm_fit_q   <= cm_fit_s2;
          cm_room_q  <= cm_room_s2;
          cm_state_q <= CM_CHK3;
        end
        CM_CHK3: begin
          cm_state_q <= cm_ok_s3 ? CM_WAIT : CM_IDLE;
        end
        // A write chunk whose data started before the commit passed its EN and VALID check
        // then, so it must reach the queue and run before the apply. New chunks of the
        // channel are stopped first, and the hold waits for the started ones to be queued.
        // Reads stay open meanwhile, because a master may send the rest of a chunk only after
        // it has seen R data.
        CM_WAIT: begin
          if (cm_cs_ready) begin
            cm_wr_hold_q[cm_ch] <= 1'b1;
            cm_state_q <= CM_GATE;
          end
        end
        CM_GATE: begin
          if (pm_close) begin
            cm_wr_hold_q <= {NUM_CH{1'b0}};
            cm_state_q   <= CM_WAIT;
          end else if (!sp_wr_open[cm_ch]) begin
            cm_hold_q[cm_ch] <= 1'b1;
            cm_state_q <= CM_HOLD;
          end
        end
        // HOLD gives the hold one cycle to reach the queue before idle is trusted
        CM_HOLD, CM_DRAIN: begin
          if (pm_close) begin
            cm_hold_q <= {NUM_CH{1'b0}};
            cm_wr_hold_q <= {NUM_CH{1'b0}};
            cm_state_q <= CM_WAIT;
          end else if (cm_state_q == CM_HOLD) begin
            cm_state_q <= CM_DRAIN;
          end else if (ch_idle[cm_ch] && mt_idle) begin
            if (cm_need_wake) begin
              cm_state_q <= CM_WAKE;
            end else begin
              cm_state_q <= cm_cs_send_q ? CM_SEND : CM_APPLY;
            end
          end
        end
        CM_WAKE: begin
          if (cm_wake_undone) begin
            cm_hold_q <= {NUM_CH{1'b0}};
            cm_wr_hold_q <= {NUM_CH{1'b0}};
            cm_state_q <= CM_WAIT;
          end else if (pm_wake_done[cm_cs_q]) begin
            cm_state_q <= cm_cs_send_q ? CM_SEND : CM_APPLY;
          end
        end
        CM_SEND: begin
          if (mt_fin && mt_owner_cm_q) begin
            cm_state_q <= CM_APPLY;
          end
        end
        CM_APPLY: begin
          if (cm_do_apply) begin
            if (cm_switch_q) begin
              cm_sw_set_q <= ts_valid[{cm_cs_q, cm_ck_div}];
              cm_state_q  <= CM_SWITCH;
            end else if (cm_need_check) begin
              cm_state_q <= CM_CHECK;
            end else begin
              cm_hold_q <= {NUM_CH{1'b0}};
              cm_wr_hold_q <= {NUM_CH{1'b0}};
              cm_state_q <= CM_IDLE;
            end
          end
        end
        CM_SWITCH, CM_CHECK: begin
          if (cm_sw_done | cm_check_done | cm_check_skip) begin
            cm_hold_q <= {NUM_CH{1'b0}};
            cm_wr_hold_q <= {NUM_CH{1'b0}};
            cm_state_q <= CM_IDLE;
          end
        end
        default: cm_state_q <= CM_IDLE;
      endcase
    end
  end

  // MNT REGISTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mn_cs_q   <= {CS_IDX_W{1'b0}};
      mn_kind_q <= {OP_KIND_W{1'b0}};
      mn_tmpl_q <= {TMPL_IDX_W{1'b0}};
      mn_busy_q <= 1'b0;
      mn_wait_q <= 1'b0;
    end else begin
      if (mn_wr_en && !mn_busy_q) begin
        mn_cs_q   <= mn_wr_cs;
        mn_kind_q <= mn_wr_kind;
        mn_tmpl_q <= mn_wr_tmpl;
        mn_busy_q <= 1'b1;
        mn_wait_q <= 1'b1;
      end else begin
        if ((mt_state_q == MT_IDLE) && (cm_state_q != CM_SEND) && mn_wait_q) begin
          mn_wait_q <= 1'b0;
        end
        if (mt_fin && !mt_owner_cm_q) begin
          mn_busy_q <= 1'b0;
        end
      end
    end
  end

  // MAINTENANCE PORT, COMMIT FIRST
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mt_state_q <= MT_IDLE;
      mt_owner_cm_q <= 1'b0;
      mt_ch_q <= 1'b0;
      mt_valid_q <= {NUM_CH{1'b0}};
      mt_kind_q <= {OP_KIND_W{1'b0}};
      mt_cs_q <= 1'b0;
      mt_tmpl_q <= {TMPL_IDX_W{1'b0}};
    end else begin
      case (mt_state_q)
        MT_IDLE: begin
          if (cm_state_q == CM_SEND) begin
            mt_owner_cm_q <= 1'b1;
            mt_ch_q <= cm_ch;
            mt_valid_q[cm_ch] <= 1'b1;
            mt_kind_q <= OP_REG;
            mt_cs_q <= cm_cs_q[0];
            mt_tmpl_q <= TMPL_CFG_BASE | {{(TMPL_IDX_W - CS_IDX_W) {1'b0}}, cm_cs_q};
            mt_state_q <= MT_ISSUE;
          end else if (mn_wait_q) begin
            mt_owner_cm_q <= 1'b0;
            mt_ch_q <= mn_cs_q[CS_IDX_W-1];
            mt_valid_q[mn_cs_q[CS_IDX_W-1]] <= 1'b1;
            mt_kind_q <= mn_kind_q;
            mt_cs_q <= mn_cs_q[0];
            mt_tmpl_q <= mn_tmpl_q;
            mt_state_q <= MT_ISSUE;
          end
        end
        MT_ISSUE: begin
          if (ch_mt_ready[mt_ch_q]) begin
            mt_valid_q <= {NUM_CH{1'b0}};
            mt_state_q <= ch_mt_done[mt_ch_q] ? MT_IDLE : MT_WAIT;
          end
        end
        MT_WAIT: begin
          if (ch_mt_done[mt_ch_q]) begin
            mt_state_q <= MT_IDLE;
          end
        end
        default: mt_state_q <= MT_IDLE;
      endcase
    end
  end

  // OUTPUTS
  assign cm_pending = cm_pending_q;
  assign cm_send = cm_send_q;
  assign cm_apply = cm_do_apply ? cm_cs_onehot : {NUM_CS{1'b0}};
  assign cm_apply_cfg = cm_cfg_q;
  assign cm_refused = cm_refuse ? cm_cs_onehot : {NUM_CS{1'b0}};
  assign cm_remap = cm_do_apply & cm_remap_q;
  assign rg_hold = cm_hold_q;
  assign rg_wr_hold = cm_wr_hold_q;
  assign cm_wake_req = ((cm_state_q == CM_WAKE) || (cm_state_q == CM_CHECK)) ? cm_cs_onehot :
      {NUM_CS{1'b0}};
  assign cm_wake_verify = (cm_state_q == CM_CHECK) ? cm_cs_onehot : {NUM_CS{1'b0}};
  assign cm_sw_req = (cm_state_q == CM_SWITCH) ? ({{(NUM_CH - 1) {1'b0}}, 1'b1} << cm_ch) :
      {NUM_CH{1'b0}};
  assign cm_sw_cs = {NUM_CH{cm_cs_q[0]}};
  assign cm_sw_checked = ((cm_state_q == CM_SWITCH) && cm_sw_set_q) ? cm_cs_onehot : {NUM_CS{1'b0}};
  assign cm_sw_old_ratio = {NUM_CH{cm_old_ratio_q}};
  assign cm_sw_new_ratio = {NUM_CH{cm_ck_div}};

  assign mn_cs = mn_cs_q;
  assign mn_kind = mn_kind_q;
  assign mn_tmpl = mn_tmpl_q;
  assign mn_busy = mn_busy_q;

  assign rg_mt_valid = mt_valid_q;
  assign rg_mt_kind = {NUM_CH{mt_kind_q}};
  assign rg_mt_cs = {NUM_CH{mt_cs_q}};
  assign rg_mt_tmpl = {NUM_CH{mt_tmpl_q}};

endmodule
