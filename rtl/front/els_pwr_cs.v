// Power state of one chip select: sleep entry, wake pulse, wake timer and wake verify.
module els_pwr_cs (
    clk,
    rst_n,
    cs_go_sleep,
    cs_go_wake,
    cs_sleep_hs,
    cs_en,
    cs_wake_time,
    cs_enable_ok,
    cm_wake_req,
    cm_wake_verify,
    cs_mnt_wake,
    cs_op_req,
    cs_op_kind,
    cs_op_tmpl,
    cs_op_done,
    cs_vf_want,
    cs_vf_grant,
    cs_vf_req,
    dt_applied,
    tr_vf_done,
    tr_vf_fail,
    tr_vf_bad,
    cs_state,
    cs_block,
    cs_apply,
    cs_quiet,
    cs_entering,
    cs_asleep,
    cs_awake,
    cs_wake_done,
    cs_retrained,
    cs_vf_fail_evt,
    cs_wake_err_evt
);

  `include "els_defs.vh"

  localparam integer ST_W = 4;
  localparam [ST_W-1:0] ST_AWAKE = 4'd0;
  localparam [ST_W-1:0] ST_UNKNOWN = 4'd1;  // possibly asleep since reset, not blocked
  localparam [ST_W-1:0] ST_ENTER = 4'd2;
  localparam [ST_W-1:0] ST_SLEEP = 4'd3;
  localparam [ST_W-1:0] ST_WAKE_OP = 4'd4;
  localparam [ST_W-1:0] ST_WAKE_TIME = 4'd5;
  localparam [ST_W-1:0] ST_APPLY = 4'd6;
  localparam [ST_W-1:0] ST_VF_WAIT = 4'd7;
  localparam [ST_W-1:0] ST_VF_RUN = 4'd8;
  localparam [ST_W-1:0] ST_APPLY_WAIT = 4'd9;

  // The tracker defers a whole offset while its reference request is out, which the predictor
  // answers within a few tens of cycles. The verify waits for the moved codes, or for at most
  // APPLY_WAIT_MAX cycles so that a tracker that never reports cannot hold the wake.
  localparam [WAKE_TIME_W-1:0] APPLY_WAIT_MAX = 24'd64;

  localparam integer WHY_W = 2;
  localparam [WHY_W-1:0] WHY_EXIT = 2'd0;  // handshake exit, apply and verify follow
  localparam [WHY_W-1:0] WHY_ENABLE = 2'd1;  // commit enables a CS that may be asleep
  localparam [WHY_W-1:0] WHY_MNT = 2'd2;  // firmware sent the pulse through MNT
  localparam [WHY_W-1:0] WHY_CHECK = 2'd3;  // commit enables a CS with valid codes

  input wire clk;
  input wire rst_n;

  // PHASE COMMANDS
  input wire cs_go_sleep;
  input wire cs_go_wake;
  input wire cs_sleep_hs;  // PWR_CTRL.MODE of this CS
  input wire cs_en;
  input wire [WAKE_TIME_W-1:0] cs_wake_time;
  input wire cs_enable_ok;  // no handshake sleep under way

  // WAKE REQUESTS OUTSIDE THE HANDSHAKE
  input wire cm_wake_req;
  input wire cm_wake_verify;  // live codes VALID, apply and verify before the answer
  input wire cs_mnt_wake;

  // CHANNEL OP
  output wire cs_op_req;
  output wire [OP_KIND_W-1:0] cs_op_kind;
  output wire [TMPL_IDX_W-1:0] cs_op_tmpl;
  input wire cs_op_done;

  // VERIFY
  output wire cs_vf_want;
  input wire cs_vf_grant;
  output wire cs_vf_req;
  input wire dt_applied;  // tracker owes no whole offset, seen without a flop in between
  input wire tr_vf_done;
  input wire tr_vf_fail;
  input wire tr_vf_bad;

  // STATUS
  output reg [PWR_STATE_W-1:0] cs_state;
  output wire cs_block;
  output wire cs_apply;
  output wire cs_quiet;
  output wire cs_entering;
  output wire cs_asleep;
  output wire cs_awake;
  output reg cs_wake_done;
  output reg cs_retrained;
  output reg cs_vf_fail_evt;
  output reg cs_wake_err_evt;

  reg [ST_W-1:0] cs_st_q;
  reg [WHY_W-1:0] cs_why_q;
  reg cs_hs_q;
  reg [WAKE_TIME_W-1:0] cs_timer_q;

  wire timer_end = (cs_timer_q <= {{(WAKE_TIME_W - 1) {1'b0}}, 1'b1});
  wire take_enable = cm_wake_req && cs_enable_ok && (cs_st_q == ST_UNKNOWN);
  wire [WHY_W-1:0] enable_why = cm_wake_verify ? WHY_CHECK : WHY_ENABLE;

  // A CS already awake answers the commit at once, or starts its verify at once when the codes
  // are valid, except in the cycle its last answer is out
  wire enable_awake = cm_wake_req && (cs_st_q == ST_AWAKE) && !cs_wake_done;
  wire answer_enable = enable_awake && !cm_wake_verify;
  wire check_enable = enable_awake && cm_wake_verify && cs_enable_ok;
  wire mnt_restart = cs_mnt_wake && ((cs_st_q == ST_AWAKE) || (cs_st_q == ST_UNKNOWN) ||
      ((cs_st_q == ST_WAKE_TIME) && (cs_why_q == WHY_MNT)));

  // STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cs_st_q <= ST_UNKNOWN;
      cs_why_q <= WHY_EXIT;
      cs_hs_q <= 1'b0;
      cs_timer_q <= {WAKE_TIME_W{1'b0}};
      cs_wake_done <= 1'b0;
      cs_retrained <= 1'b0;
      cs_vf_fail_evt <= 1'b0;
      cs_wake_err_evt <= 1'b0;
    end else begin
      cs_wake_done <= answer_enable;
      cs_vf_fail_evt <= 1'b0;
      cs_wake_err_evt <= 1'b0;

      if ((cs_st_q == ST_WAKE_TIME) || (cs_st_q == ST_APPLY_WAIT)) begin
        cs_timer_q <= cs_timer_q - 1'b1;
      end

      if (mnt_restart) begin
        cs_st_q <= ST_WAKE_TIME;
        cs_why_q <= WHY_MNT;
        cs_timer_q <= cs_wake_time;
      end else begin
        case (cs_st_q)
          ST_AWAKE: begin
            if (cs_go_sleep) begin
              cs_st_q <= ST_ENTER;
              cs_hs_q <= cs_sleep_hs;
            end else if (check_enable) begin
              cs_st_q  <= ST_APPLY;
              cs_why_q <= WHY_CHECK;
            end
          end
          ST_UNKNOWN: begin
            if (take_enable) begin
              cs_st_q  <= ST_WAKE_OP;
              cs_why_q <= enable_why;
            end
          end
          ST_ENTER: begin
            if (cs_op_done) begin
              cs_st_q <= ST_SLEEP;
            end
          end
          ST_SLEEP: begin
            if (cs_go_wake) begin
              cs_st_q  <= ST_WAKE_OP;
              cs_why_q <= WHY_EXIT;
            end
          end
          ST_WAKE_OP: begin
            if (cs_op_done) begin
              cs_st_q <= ST_WAKE_TIME;
              cs_timer_q <= cs_wake_time;
            end
          end
          ST_WAKE_TIME: begin
            if (timer_end) begin
              if ((cs_why_q == WHY_EXIT) || (cs_why_q == WHY_CHECK)) begin
                cs_st_q <= ST_APPLY;
              end else begin
                cs_st_q <= ST_AWAKE;
                cs_wake_done <= (cs_why_q == WHY_ENABLE);
              end
            end
          end
          // A CS disabled while asleep is woken but not verified. An enable is verified
          // although the commit has not applied it yet.
          ST_APPLY: begin
            cs_st_q <= (cs_en || (cs_why_q == WHY_CHECK)) ? ST_APPLY_WAIT : ST_AWAKE;
            cs_timer_q <= APPLY_WAIT_MAX;
          end
          // The tracker shows the apply pulse from the next cycle on
          ST_APPLY_WAIT: begin
            if (dt_applied || timer_end) begin
              cs_st_q <= ST_VF_WAIT;
            end
          end
          ST_VF_WAIT: begin
            if (cs_vf_grant) begin
              cs_st_q <= ST_VF_RUN;
            end
          end
          ST_VF_RUN: begin
            if (tr_vf_done) begin
              cs_st_q <= ST_AWAKE;
              cs_wake_done <= (cs_why_q == WHY_CHECK);
              cs_retrained <= tr_vf_fail;
              cs_vf_fail_evt <= tr_vf_fail;
              cs_wake_err_evt <= tr_vf_bad;
            end
          end
          default: cs_st_q <= ST_UNKNOWN;
        endcase
      end
    end
  end

  // OUTPUTS
  always @* begin
    case (cs_st_q)
      ST_AWAKE: cs_state = PS_AWAKE;
      ST_ENTER: cs_state = PS_ENTER;
      ST_UNKNOWN, ST_SLEEP: cs_state = PS_ASLEEP;
      default: cs_state = PS_WAKING;
    endcase
  end

  assign cs_op_req = (cs_st_q == ST_ENTER) || (cs_st_q == ST_WAKE_OP);
  assign cs_op_kind = (cs_st_q == ST_ENTER) ? OP_REG : OP_WAKE;
  assign cs_op_tmpl = cs_hs_q ? TMPL_HS : TMPL_DPD;
  assign cs_block = (cs_st_q == ST_ENTER) || (cs_st_q == ST_SLEEP) ||
      (cs_st_q == ST_WAKE_OP) || (cs_st_q == ST_WAKE_TIME);
  assign cs_apply = (cs_st_q == ST_APPLY);
  assign cs_vf_want = (cs_st_q == ST_VF_WAIT);
  assign cs_vf_req = (cs_st_q == ST_VF_RUN);
  assign cs_quiet = (cs_st_q == ST_AWAKE) || (cs_st_q == ST_UNKNOWN);
  assign cs_entering = (cs_st_q == ST_ENTER);
  assign cs_asleep = (cs_st_q == ST_SLEEP);
  assign cs_awake = (cs_st_q == ST_AWAKE);

endmodule
