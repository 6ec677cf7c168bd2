// Assertions for the maintenance-slot arbiter.
module els_mnt_arb_chk (
    clk,
    rst_n,
    pm_block,
    tr_lock,
    pm_op_valid,
    pm_op_ready,
    pm_op_kind,
    pm_op_cs,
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
    tr_res_bad,
    mt_valid,
    mt_ready,
    mt_kind,
    mt_cs,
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
    ma_dest,
    ma_cs,
    ma_len,
    ma_strobe,
    ma_deskew,
    ma_busy,
    ma_state_q,
    ma_owner_q,
    withdraw,
    slot_blocked,
    rp_cmp_valid,
    rp_cmp_fail,
    rp_cmp_pass,
    rp_cpl_status,
    pm_close,
    al_ok,
    al_probe_cs_max,
    sq_idle,
    ma_hold,
    ma_cs_max,
    cfg_cs_max,
    cfg_hmin,
    phy_cs_n
);

  `include "els_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [CS_PER_CH-1:0] pm_block;
  input logic tr_lock;
  input logic pm_op_valid;
  input logic pm_op_ready;
  input logic [OP_KIND_W-1:0] pm_op_kind;
  input logic pm_op_cs;
  input logic pm_op_done;
  input logic tr_op_valid;
  input logic tr_op_ready;
  input logic tr_op_cs;
  input logic tr_op_short;
  input logic [STROBE_W-1:0] tr_op_strobe;
  input logic [DESKEW_BUS_W-1:0] tr_op_deskew;
  input logic tr_res_valid;
  input logic [DQ_BITS-1:0] tr_res_fail;
  input logic [DQ_BITS*PASS_CNT_W-1:0] tr_res_pass;
  input logic tr_res_bad;
  input logic mt_valid;
  input logic mt_ready;
  input logic [OP_KIND_W-1:0] mt_kind;
  input logic mt_cs;
  input logic mt_done;
  input logic dt_op_valid;
  input logic dt_op_ready;
  input logic dt_op_cs;
  input logic [STROBE_W-1:0] dt_op_strobe;
  input logic [DESKEW_BUS_W-1:0] dt_op_deskew;
  input logic dt_res_valid;
  input logic [DQ_BITS*PASS_CNT_W-1:0] dt_res_pass;
  input logic dt_res_bad;
  input logic ma_valid;
  input logic sc_mt_ready;
  input logic [OP_KIND_W-1:0] ma_kind;
  input logic [DEST_W-1:0] ma_dest;
  input logic ma_cs;
  input logic [LEN_W-1:0] ma_len;
  input logic [STROBE_W-1:0] ma_strobe;
  input logic [DESKEW_BUS_W-1:0] ma_deskew;
  input logic ma_busy;
  input logic [1:0] ma_state_q;
  input logic [1:0] ma_owner_q;
  input logic withdraw;
  input logic slot_blocked;
  input logic rp_cmp_valid;
  input logic [DQ_BITS-1:0] rp_cmp_fail;
  input logic [DQ_BITS*PASS_CNT_W-1:0] rp_cmp_pass;
  input logic [CPL_W-1:0] rp_cpl_status;
  input logic pm_close;
  input logic al_ok;
  input logic [CS_MAX_W-1:0] al_probe_cs_max;
  input logic sq_idle;
  input logic ma_hold;
  input logic [CS_PER_CH*CS_MAX_W-1:0] ma_cs_max;
  input logic [CS_PER_CH*CS_MAX_W-1:0] cfg_cs_max;
  input logic [CS_PER_CH*CS_HMIN_W-1:0] cfg_hmin;
  input logic [CS_PER_CH-1:0] phy_cs_n;

  localparam [LEN_W-1:0] PROBE_LEN = LEN_W'(PAT_PROBE_LEN - 1);
  localparam [LEN_W-1:0] TRAIN_LEN = LEN_W'(PAT_TRAIN_LEN - 1);
  localparam integer PROBE_START = 6;  // cycles from a probe's take to its CS# fall, HMIN aside

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // GRANTS
  a_one_grant :
  assert property ($onehot0({pm_op_ready, tr_op_ready, mt_ready, dt_op_ready}));
  a_pm_ready_valid :
  assert property (pm_op_ready |-> pm_op_valid);
  a_tr_ready_valid :
  assert property (tr_op_ready |-> tr_op_valid);
  a_mt_ready_valid :
  assert property (mt_ready |-> mt_valid);
  a_dt_ready_valid :
  assert property (dt_op_ready |-> dt_op_valid);
  a_no_probe_in_training :
  assert property (dt_op_ready |-> !tr_lock);

  // A block ends an offer one cycle after it rises, so a grant needs the CS unblocked in the
  // cycle before
  logic [CS_PER_CH-1:0] block_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) block_q <= '0;
    else block_q <= pm_block;
  end

  a_tr_not_blocked :
  assert property (tr_op_ready |-> !block_q[tr_op_cs]);
  a_mt_not_blocked :
  assert property (mt_ready |-> !block_q[mt_cs]);
  a_dt_not_blocked :
  assert property (dt_op_ready |-> !block_q[dt_op_cs]);

  // OFFER TO THE SCHEDULER
  // An offer stays until taken unless its owner lets go, which hides it at once, or its CS
  // gets blocked, which ends it in the next cycle
  logic owner_asks;
  always_comb begin
    case (ma_owner_q)
      2'd0: owner_asks = pm_op_valid;
      2'd1: owner_asks = tr_op_valid;
      2'd2: owner_asks = mt_valid;
      default: owner_asks = dt_op_valid && !tr_lock && !pm_close && al_ok;
    endcase
  end

  // A probe's offer is also hidden while the sequencer is busy
  a_offer_held :
  assert property (ma_valid && !sc_mt_ready && !slot_blocked |=>
      ma_valid || !owner_asks || (ma_owner_q == 2'd3 && !sq_idle));
  a_offer_asked :
  assert property (ma_valid |-> owner_asks);
  a_block_ends_offer :
  assert property (ma_valid && !sc_mt_ready && slot_blocked |=> !ma_valid && !ma_busy);
  a_offer_stable :
  assert property (ma_valid && !sc_mt_ready ##1 ma_valid |-> $stable(
      {ma_kind, ma_dest, ma_cs, ma_strobe, ma_deskew}
  ));
  c_offer_withdrawn :
  cover property (ma_valid && !sc_mt_ready ##1 !ma_valid && (ma_owner_q != 2'd0));
  a_owner_still_asks :
  assert property (ma_valid |-> (ma_owner_q == 2'd0 && pm_op_valid) || (ma_owner_q == 2'd1 &&
      tr_op_valid) || (ma_owner_q == 2'd2 && mt_valid) || (ma_owner_q == 2'd3 && dt_op_valid));
  // The fields registered at the offer are still those of the request
  a_fields_current :
  assert property (ma_valid |->
      (ma_owner_q == 2'd0 && {ma_kind, ma_cs} == {pm_op_kind, pm_op_cs}) ||
      (ma_owner_q == 2'd1 && {ma_cs, ma_strobe, ma_deskew} ==
          {tr_op_cs, tr_op_strobe, tr_op_deskew}) ||
      (ma_owner_q == 2'd2 && {ma_kind, ma_cs} == {mt_kind, mt_cs}) ||
      (ma_owner_q == 2'd3 && {ma_cs, ma_strobe, ma_deskew} ==
          {dt_op_cs, dt_op_strobe, dt_op_deskew}));
  a_pattern_to_compare :
  assert property (ma_valid |-> ((ma_kind == OP_PAT) == (ma_dest == DEST_CMP)));

  // READ LENGTHS
  a_probe_len :
  assert property (ma_valid && (ma_owner_q == 2'd3) |-> ma_len == PROBE_LEN);
  a_training_len :
  assert property (ma_valid && (ma_owner_q == 2'd1) |->
      ma_len == (tr_op_short ? PROBE_LEN : TRAIN_LEN));

  // COMPLETIONS
  a_one_completion :
  assert property ($onehot0({pm_op_done, mt_done, tr_res_valid, dt_res_valid}));
  a_completion_after_run :
  assert property (pm_op_done || mt_done || tr_res_valid || dt_res_valid |-> !ma_valid);

  // A result is the compare of the cycle before. A cut or timed-out read has no match count,
  // and training sees every DQ of it as failed.
  logic [DQ_BITS*PASS_CNT_W-1:0] cmp_pass_q;
  logic [DQ_BITS-1:0] cmp_fail_q;
  logic cmp_bad_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_pass_q <= '0;
      cmp_fail_q <= '0;
      cmp_bad_q  <= 1'b0;
    end else if (rp_cmp_valid) begin
      cmp_pass_q <= rp_cmp_pass;
      cmp_fail_q <= rp_cmp_fail;
      cmp_bad_q  <= rp_cpl_status != CPL_OK;
    end
  end

  a_result_after_compare :
  assert property (tr_res_valid || dt_res_valid |-> $past(rp_cmp_valid));
  a_probe_result :
  assert property (dt_res_valid |->
      dt_res_bad == cmp_bad_q && dt_res_pass == (cmp_bad_q ? '0 : cmp_pass_q));
  a_training_result :
  assert property (tr_res_valid |->
      tr_res_bad == cmp_bad_q && tr_res_pass == (cmp_bad_q ? '0 : cmp_pass_q) &&
      tr_res_fail == (cmp_bad_q ? '1 : cmp_fail_q));
  c_probe_bad :
  cover property (dt_res_valid && dt_res_bad);

  a_busy_state :
  assert property (ma_busy == (ma_state_q != 2'd0));

  // EXCLUSIVE OWNERSHIP
  // From its grant to its completion an op owns the slot alone, and the slot keeps its owner
  // from the offer to the end of the run
  wire [3:0] grant = {dt_op_ready, mt_ready, tr_op_ready, pm_op_ready};
  wire [3:0] done = {dt_res_valid, mt_done, tr_res_valid, pm_op_done};
  logic flight_q;
  logic [3:0] owner_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= 1'b0;
      owner_q  <= '0;
    end else if (grant != '0) begin
      flight_q <= 1'b1;
      owner_q  <= grant;
    end else if (done != '0) begin
      flight_q <= 1'b0;
    end
  end

  a_no_grant_in_flight :
  assert property (flight_q |-> grant == '0);
  a_done_to_owner :
  assert property (done != '0 |-> flight_q && done == owner_q);
  a_flight_run :
  assert property (flight_q == (ma_state_q == 2'd2 || done != '0));
  a_owner_held :
  assert property (ma_busy ##1 ma_busy |-> $stable(ma_owner_q));

  // PRIORITY AND PROGRESS
  // An idle slot goes to the highest eligible requester in the next cycle. A requester that
  // stays eligible with none above it waits at most two cycles that are not spent on an offer
  // refused by the scheduler or on a running op.
  wire [3:0] elig = {
    dt_op_valid && !tr_lock && !pm_close && !pm_block[dt_op_cs] && al_ok,
    mt_valid && !pm_block[mt_cs],
    tr_op_valid && !pm_block[tr_op_cs],
    pm_op_valid
  };
  wire [3:0] first = elig & ~(elig - 4'd1);
  wire [3:0] above = {|elig[2:0], |elig[1:0], elig[0], 1'b0};
  wire sched_turn = (ma_state_q == 2'd1 && owner_asks && !(ma_valid && sc_mt_ready)) ||
      ma_state_q == 2'd2;

  a_idle_to_first :
  assert property (!ma_busy && elig != '0 |=> ma_busy && 4'(1 << ma_owner_q) == $past(first));
  a_idle_stays :
  assert property (!ma_busy && elig == '0 |=> !ma_busy);

  for (genvar g = 0; g < 4; g++) begin : g_wait
    wire waiting = elig[g] && !above[g] && !grant[g];
    logic [2:0] own_q;
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) own_q <= '0;
      else if (!waiting) own_q <= '0;
      else if (!sched_turn && own_q != 3'd7) own_q <= own_q + 1'b1;
    end

    a_wait_own :
    assert property (own_q <= 3'd2);
  end

  // PROBES
  // A probe is taken only with the sequencer idle and never once pm_close is up. Until it is
  // taken, traffic is held only for it. While it runs the sequencer sees its CS# limit.
  a_probe_seq_idle :
  assert property (dt_op_ready |-> sq_idle);
  a_probe_not_closed :
  assert property (dt_op_ready |-> !pm_close);
  a_probe_allowed :
  assert property (dt_op_ready |-> al_ok);
  a_hold_for_probe :
  assert property (ma_hold |-> ma_state_q == 2'd1 && ma_owner_q == 2'd3 && owner_asks && !ma_valid);
  a_probe_cs_max :
  assert property (ma_state_q == 2'd2 && ma_owner_q == 2'd3 |->
      ma_cs_max == {CS_PER_CH{al_probe_cs_max}});
  a_other_cs_max :
  assert property (!(ma_state_q == 2'd2 && ma_owner_q == 2'd3) |-> ma_cs_max == cfg_cs_max);

  // PROBES AFTER PM_CLOSE
  // pm_close rises two cycles after the first clock edge that samples pwr_req high, so the last
  // probe is taken one cycle after that edge. It starts PROBE_START cycles after its take, or
  // once both CS# have been high for the HMIN of the CS that ended the last burst. That CS is
  // taken from the pins, not from the sequencer.
  localparam integer CLOSE_W = 6;
  logic [CLOSE_W-1:0] closed_q;
  logic low_q;
  logic ended_cs_q;  // CS whose CS# was low last
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_q <= '0;
      low_q <= 1'b0;
      ended_cs_q <= 1'b0;
    end else begin
      closed_q <= !pm_close ? '0 : ((closed_q == '1) ? closed_q : closed_q + 1'b1);
      low_q <= !(&phy_cs_n);
      if (!(&phy_cs_n)) ended_cs_q <= phy_cs_n[0];
    end
  end

  // In the cycle of the probe's CS# fall ended_cs_q still names the burst before it
  wire probe_fall = ma_state_q == 2'd2 && ma_owner_q == 2'd3 && !(&phy_cs_n) && !low_q;
  wire [CS_HMIN_W-1:0] ended_hmin = cfg_hmin[ended_cs_q*CS_HMIN_W+:CS_HMIN_W];
  wire [CLOSE_W-1:0] probe_hold = (ended_hmin == '0) ? CLOSE_W'(1) : CLOSE_W'(ended_hmin);

  a_probe_start_after_close :
  assert property (probe_fall && pm_close |-> closed_q + CLOSE_W'(2) <= probe_hold + CLOSE_W'(PROBE_START));
  c_probe_after_close :
  cover property (probe_fall && pm_close);

  // PROBE AT THE BURST BOUNDARY
  // A probe asking with its allowance, with no request above it, holds the slot until the
  // traffic already handed to the sequencer is through: at most two bursts, the running one and
  // an unchained op offered before the hold was seen. Each takes at most CS_MAX + max(HMIN, 1)
  // cycles plus 31 + 16 for its last words, and 8 cycles cover the arbiter and the op start.
  // Cycles in which the scheduler refuses the shown offer are not counted. A starved probe,
  // acquiring or not, reaches the arbiter like any other, so the bound runs from its offer.
  localparam integer TAIL = 31 + 16;
  localparam integer ARB_SLACK = 8;
  localparam integer BOUNDARY_W = 14;

  wire [CS_MAX_W-1:0] cs_max0 = cfg_cs_max[0+:CS_MAX_W];
  wire [CS_MAX_W-1:0] cs_max1 = cfg_cs_max[CS_MAX_W+:CS_MAX_W];
  wire [CS_HMIN_W-1:0] hmin0 = cfg_hmin[0+:CS_HMIN_W];
  wire [CS_HMIN_W-1:0] hmin1 = cfg_hmin[CS_HMIN_W+:CS_HMIN_W];
  wire [CS_HMIN_W-1:0] hmin_top = (hmin0 > hmin1) ? hmin0 : hmin1;
  wire [BOUNDARY_W-1:0] burst_max = BOUNDARY_W'((cs_max0 > cs_max1) ? cs_max0 : cs_max1) +
      BOUNDARY_W'((hmin_top == '0) ? 1 : hmin_top) + BOUNDARY_W'(TAIL);
  wire [BOUNDARY_W-1:0] boundary_bound = 2 * burst_max + BOUNDARY_W'(ARB_SLACK);

  wire probe_holds = (ma_state_q == 2'd1) && (ma_owner_q == 2'd3);
  wire probe_waits = elig[3] && !dt_op_ready && (probe_holds || (!ma_busy && !above[3]));
  logic [BOUNDARY_W-1:0] boundary_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) boundary_q <= '0;
    else if (!probe_waits) boundary_q <= '0;
    else if (!(ma_valid && !sc_mt_ready) && boundary_q != '1) boundary_q <= boundary_q + 1'b1;
  end

  a_probe_boundary :
  assert property (boundary_q <= boundary_bound);
  c_probe_after_burst :
  cover property (dt_op_ready && boundary_q > BOUNDARY_W'(TAIL));

  c_withdrawn_blocked :
  cover property (withdraw && slot_blocked);
  c_probe_granted :
  cover property (dt_op_ready);
  c_training_granted :
  cover property (tr_op_ready);
  // A probe request held while training holds the channel, and a sleep op taken ahead of a
  // waiting probe
  c_probe_held_training :
  cover property (dt_op_valid && tr_lock);
  c_pm_over_probe :
  cover property (pm_op_ready && elig[3]);

endmodule

bind els_mnt_arb els_mnt_arb_chk u_chk (.*);
