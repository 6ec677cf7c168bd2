// Formal harness of the maintenance-slot arbiter with free requesters and a scheduler that ends every op it takes.
module els_mnt_arb_formal (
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
    pm_op_valid,
    pm_op_kind,
    pm_op_cs,
    tr_op_valid,
    tr_op_cs,
    tr_op_short,
    mt_valid,
    mt_kind,
    mt_cs,
    dt_op_valid,
    dt_op_cs,
    sc_mt_ready,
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

  // Scheduler bounds: an offer whose owner asks is not taken for at most
  // TAKE_MAX cycles in a row, a probe's hidden while the sequencer is busy
  // included, and a taken op ends at most RUN_MAX cycles after the take. A
  // probe never
  // waits behind a refused offer, because any other offer is withdrawn once
  // its owner is no longer eligible, at once when the owner lets go and one
  // cycle later when its CS is blocked. An offer can be taken in that cycle.
  localparam integer TAKE_MAX = 3;
  localparam integer RUN_MAX = 4;
  localparam integer WAIT_MAX = 2 * TAKE_MAX + RUN_MAX + 3;
  localparam integer WAIT_PROBE = TAKE_MAX + RUN_MAX + 3;
  localparam integer CNT_W = 5;

  input logic clk;
  input logic rst_n;
  input logic [ALLOW_SHARE_W-1:0] cfg_allow_share;
  input logic [CS_PER_CH-1:0] cfg_en;
  input logic [CS_PER_CH*LAT_W-1:0] cfg_lat;
  input logic [CS_PER_CH-1:0] cfg_ck_div;
  input logic [CS_PER_CH*CS_MAX_W-1:0] cfg_cs_max;
  input logic [CS_PER_CH*CS_HMIN_W-1:0] cfg_hmin;
  input logic [CS_PER_CH-1:0] pm_block;
  input logic pm_close;
  input logic tr_lock;
  input logic pm_op_valid;
  input logic [OP_KIND_W-1:0] pm_op_kind;
  input logic pm_op_cs;
  input logic tr_op_valid;
  input logic tr_op_cs;
  input logic tr_op_short;
  input logic mt_valid;
  input logic [OP_KIND_W-1:0] mt_kind;
  input logic mt_cs;
  input logic dt_op_valid;
  input logic dt_op_cs;
  input logic sc_mt_ready;
  input logic sq_idle;
  input logic sq_burst_open;
  input logic sq_mt_end;
  input logic rp_cmp_valid;
  input logic [DQ_BITS-1:0] rp_cmp_fail;
  input logic [DQ_BITS*PASS_CNT_W-1:0] rp_cmp_pass;
  input logic [CPL_W-1:0] rp_cpl_status;
  input logic [CS_PER_CH-1:0] phy_cs_n;
  input logic phy_ck_en;
  input logic phy_rx_valid;

  // DESIGN
  logic pm_op_ready;
  logic pm_op_done;
  logic tr_op_ready;
  logic tr_res_valid;
  logic [DQ_BITS-1:0] tr_res_fail;
  logic [DQ_BITS*PASS_CNT_W-1:0] tr_res_pass;
  logic tr_res_timeout;
  logic tr_res_bad;
  logic mt_ready;
  logic mt_done;
  logic dt_op_ready;
  logic dt_res_valid;
  logic [DQ_BITS*PASS_CNT_W-1:0] dt_res_pass;
  logic dt_res_bad;
  logic ma_valid;
  logic [OP_KIND_W-1:0] ma_kind;
  logic ma_cs;
  logic [TMPL_IDX_W-1:0] ma_tmpl;
  logic [LEN_W-1:0] ma_len;
  logic [DEST_W-1:0] ma_dest;
  logic [STROBE_W-1:0] ma_strobe;
  logic [DESKEW_BUS_W-1:0] ma_deskew;
  logic ma_busy;
  logic ma_hold;
  logic [CS_PER_CH*CS_MAX_W-1:0] ma_cs_max;
  logic [ALLOW_LEVEL_W-1:0] ma_allow_level;

  els_mnt_arb u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_allow_share(cfg_allow_share),
      .cfg_en         (cfg_en),
      .cfg_lat        (cfg_lat),
      .cfg_ck_div     (cfg_ck_div),
      .cfg_cs_max     (cfg_cs_max),
      .cfg_hmin       (cfg_hmin),
      .pm_block       (pm_block),
      .pm_close       (pm_close),
      .tr_lock        (tr_lock),
      .dt_strobe     ('0),
      .dt_deskew     ('0),
      .pm_op_valid   (pm_op_valid),
      .pm_op_ready   (pm_op_ready),
      .pm_op_kind    (pm_op_kind),
      .pm_op_cs      (pm_op_cs),
      .pm_op_tmpl    (TMPL_DPD),
      .pm_op_done    (pm_op_done),
      .tr_op_valid   (tr_op_valid),
      .tr_op_ready   (tr_op_ready),
      .tr_op_cs      (tr_op_cs),
      .tr_op_short   (tr_op_short),
      .tr_op_strobe  ('0),
      .tr_op_deskew  ('0),
      .tr_res_valid  (tr_res_valid),
      .tr_res_fail   (tr_res_fail),
      .tr_res_pass   (tr_res_pass),
      .tr_res_timeout(tr_res_timeout),
      .tr_res_bad    (tr_res_bad),
      .mt_valid      (mt_valid),
      .mt_ready      (mt_ready),
      .mt_kind       (mt_kind),
      .mt_cs         (mt_cs),
      .mt_tmpl       (TMPL_CFG_BASE),
      .mt_done       (mt_done),
      .dt_op_valid   (dt_op_valid),
      .dt_op_ready   (dt_op_ready),
      .dt_op_cs      (dt_op_cs),
      .dt_op_strobe  ('0),
      .dt_op_deskew  ('0),
      .dt_res_valid  (dt_res_valid),
      .dt_res_pass   (dt_res_pass),
      .dt_res_bad    (dt_res_bad),
      .ma_valid      (ma_valid),
      .sc_mt_ready   (sc_mt_ready),
      .ma_kind       (ma_kind),
      .ma_cs         (ma_cs),
      .ma_tmpl       (ma_tmpl),
      .ma_len        (ma_len),
      .ma_dest       (ma_dest),
      .ma_strobe     (ma_strobe),
      .ma_deskew     (ma_deskew),
      .ma_busy       (ma_busy),
      .ma_hold       (ma_hold),
      .ma_cs_max     (ma_cs_max),
      .ma_allow_level(ma_allow_level),
      .sq_idle       (sq_idle),
      .sq_burst_open (sq_burst_open),
      .sq_mt_end     (sq_mt_end),
      .rp_cmp_valid  (rp_cmp_valid),
      .rp_cmp_fail   (rp_cmp_fail),
      .rp_cmp_pass   (rp_cmp_pass),
      .rp_cpl_status (rp_cpl_status),
      .phy_cs_n      (phy_cs_n),
      .phy_ck_en     (phy_ck_en),
      .phy_rx_valid  (phy_rx_valid)
  );

  // RESET IN THE FIRST CYCLE ONLY
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb assume (rst_n == !init_q);
  wire run = !init_q;

  // SCHEDULER
  // It holds one taken op and reports its end once, a compare result for a
  // pattern read and an op end for the others.
  wire take = ma_valid && sc_mt_ready;
  wire asking = u_dut.offer && u_dut.owner_asks;
  wire sched_end = sq_mt_end || rp_cmp_valid;
  logic sched_op_q;
  logic sched_pat_q;
  logic [CNT_W-1:0] refuse_q;
  logic [CNT_W-1:0] busy_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_op_q <= 1'b0;
      sched_pat_q <= 1'b0;
      refuse_q <= '0;
      busy_q <= '0;
    end else begin
      if (take) begin
        sched_op_q  <= 1'b1;
        sched_pat_q <= (ma_dest == DEST_CMP);
      end else if (sched_end) begin
        sched_op_q <= 1'b0;
      end
      refuse_q <= (asking && !take) ? refuse_q + 1'b1 : '0;
      busy_q   <= (sched_op_q && !sched_end) ? busy_q + 1'b1 : '0;
    end
  end

  always_comb begin
    assume (!sq_mt_end || (sched_op_q && !sched_pat_q));
    assume (!rp_cmp_valid || (sched_op_q && sched_pat_q));
    assume (!sc_mt_ready || !sched_op_q);
    assume (!(asking && refuse_q == CNT_W'(TAKE_MAX)) || (sc_mt_ready && sq_idle));
    assume (!(sched_op_q && busy_q == CNT_W'(RUN_MAX)) || sched_end);
  end

  // CONFIGURATION
  // It changes only at a commit, with the channel idle, so it is held for the whole run.
  localparam integer CFG_W = ALLOW_SHARE_W + CS_PER_CH * (2 + LAT_W + CS_MAX_W + CS_HMIN_W);
  wire [CFG_W-1:0] cfg = {cfg_allow_share, cfg_en, cfg_lat, cfg_ck_div, cfg_cs_max, cfg_hmin};
  logic [CFG_W-1:0] cfg_q;
  always_ff @(posedge clk) cfg_q <= cfg;
  always_comb begin
    if (run) assume (cfg == cfg_q);
  end

  // REQUESTERS
  // The power manager and MNT send register writes and wake pulses only. A
  // request that stays up and was not granted keeps its fields, because the
  // slot registers them at the offer.
  always_comb begin
    assume (pm_op_kind == OP_REG || pm_op_kind == OP_WAKE);
    assume (mt_kind == OP_REG || mt_kind == OP_WAKE);
  end

  logic [3:0] asked_q;
  logic [2*OP_KIND_W+4:0] request_q;
  wire [2*OP_KIND_W+4:0] request = {pm_op_kind, pm_op_cs, tr_op_cs, tr_op_short, mt_kind, mt_cs,
                                    dt_op_cs};
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asked_q   <= '0;
      request_q <= '0;
    end else begin
      asked_q   <= {dt_op_valid && !dt_op_ready, mt_valid && !mt_ready, tr_op_valid && !tr_op_ready,
                    pm_op_valid && !pm_op_ready};
      request_q <= request;
    end
  end

  always_comb begin
    if (run) begin
      if (asked_q[0] && pm_op_valid)
        assume ({pm_op_kind, pm_op_cs} == request_q[2*OP_KIND_W+4-:OP_KIND_W+1]);
      if (asked_q[1] && tr_op_valid) assume ({tr_op_cs, tr_op_short} == request_q[OP_KIND_W+3-:2]);
      if (asked_q[2] && mt_valid) assume ({mt_kind, mt_cs} == request_q[OP_KIND_W+1:1]);
      if (asked_q[3] && dt_op_valid) assume (dt_op_cs == request_q[0]);
    end
  end

  // ELIGIBLE
  wire pm_elig = pm_op_valid;
  wire tr_elig = tr_op_valid && !pm_block[tr_op_cs];
  wire mt_elig = mt_valid && !pm_block[mt_cs];
  wire dt_elig = dt_op_valid && !tr_lock && !pm_close && !pm_block[dt_op_cs] && u_dut.al_ok;
  wire [3:0] elig = {dt_elig, mt_elig, tr_elig, pm_elig};
  wire [3:0] above = {pm_elig || tr_elig || mt_elig, pm_elig || tr_elig, pm_elig, 1'b0};
  wire [3:0] grant = {dt_op_ready, mt_ready, tr_op_ready, pm_op_ready};
  wire [3:0] valid = {dt_op_valid, mt_valid, tr_op_valid, pm_op_valid};
  wire [3:0] done = {dt_res_valid, mt_done, tr_res_valid, pm_op_done};

  // A block ends an offer one cycle after it rises, so a grant needs the
  // requester eligible against the block of the cycle before.
  logic [CS_PER_CH-1:0] block_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) block_q <= '0;
    else block_q <= pm_block;
  end

  wire [3:0] grantable = {
    dt_op_valid && !tr_lock && !pm_close && !block_q[dt_op_cs] && u_dut.al_ok,
    mt_valid && !block_q[mt_cs],
    tr_op_valid && !block_q[tr_op_cs],
    pm_op_valid
  };

  // EXCLUSIVE OWNERSHIP
  // From its grant to its completion an op owns the slot alone.
  logic flight_q;
  logic [3:0] owner_q;
  logic [CNT_W-1:0] flight_time_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= 1'b0;
      owner_q <= '0;
      flight_time_q <= '0;
    end else begin
      if (grant != 4'd0) begin
        flight_q <= 1'b1;
        owner_q  <= grant;
      end else if (done != 4'd0) begin
        flight_q <= 1'b0;
      end
      flight_time_q <= (flight_q && done == 4'd0) ? flight_time_q + 1'b1 : '0;
    end
  end

  always_comb begin
    if (run) begin
      assert ((grant & (grant - 4'd1)) == 4'd0);
      assert ((grant & ~valid) == 4'd0);
      assert ((grant & ~grantable) == 4'd0);
      assert (!flight_q || grant == 4'd0);
      assert (done == 4'd0 || (flight_q && done == owner_q));
      assert (!ma_valid || (ma_kind == OP_PAT) == (ma_dest == DEST_CMP));
    end
  end

  // PATTERN READ LENGTHS
  localparam [LEN_W-1:0] PROBE_LEN = LEN_W'(PAT_PROBE_LEN - 1);
  localparam [LEN_W-1:0] TRAIN_LEN = LEN_W'(PAT_TRAIN_LEN - 1);
  always_comb begin
    if (run) begin
      assert (!ma_valid || u_dut.ma_owner_q != 2'd3 || ma_len == PROBE_LEN);
      assert (!ma_valid || u_dut.ma_owner_q != 2'd1 ||
              ma_len == (tr_op_short ? PROBE_LEN : TRAIN_LEN));
    end
  end

  // RESULTS
  // A result carries the compare of the cycle before, with no match count for a cut or
  // timed-out read.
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

  always_comb begin
    if (run) begin
      assert (!dt_res_valid || (dt_res_bad == cmp_bad_q &&
                                dt_res_pass == (cmp_bad_q ? '0 : cmp_pass_q)));
      assert (!tr_res_valid || (tr_res_bad == cmp_bad_q &&
                                tr_res_pass == (cmp_bad_q ? '0 : cmp_pass_q) &&
                                tr_res_fail == (cmp_bad_q ? '1 : cmp_fail_q)));
    end
  end

  // NO OWNER CHANGE WHILE THE SLOT IS BUSY
  logic busy_prev_q;
  logic [1:0] slot_owner_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_prev_q  <= 1'b0;
      slot_owner_q <= '0;
    end else begin
      busy_prev_q  <= ma_busy;
      slot_owner_q <= u_dut.ma_owner_q;
    end
  end

  always_comb begin
    if (run) begin
      assert (!busy_prev_q || !ma_busy || u_dut.ma_owner_q == slot_owner_q);
      assert (ma_busy == (u_dut.ma_state_q != 2'd0));
      assert (flight_q == (u_dut.ma_state_q == 2'd2 || done != 4'd0));
    end
  end

  // A refused offer that stays keeps its fields
  logic refused_q;
  logic [OP_KIND_W+DEST_W:0] fields_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_q <= 1'b0;
      fields_q  <= '0;
    end else begin
      refused_q <= ma_valid && !sc_mt_ready;
      fields_q  <= {ma_kind, ma_dest, ma_cs};
    end
  end

  always_comb begin
    if (run) assert (!ma_valid || !refused_q || {ma_kind, ma_dest, ma_cs} == fields_q);
  end

  // PRIORITY AT THE OFFER
  // An idle slot goes to the highest eligible requester in the next cycle.
  logic idle_q;
  logic [3:0] elig_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= 1'b0;
      elig_q <= '0;
    end else begin
      idle_q <= !ma_busy;
      elig_q <= elig;
    end
  end

  wire [3:0] first_q = elig_q & ~(elig_q - 4'd1);
  wire [3:0] offered = 4'd1 << u_dut.ma_owner_q;
  always_comb begin
    if (run) begin
      assert (!idle_q || ma_busy == (elig_q != 4'd0));
      assert (!idle_q || elig_q == 4'd0 || offered == first_q);
    end
  end

  // PROGRESS
  // A requester that stays eligible with none above it is granted within
  // WAIT_MAX cycles (a probe within WAIT_PROBE), of which the arbiter itself
  // adds at most two.
  logic [CNT_W-1:0] wait_q[4];
  logic [CNT_W-1:0] own_q[4];
  wire sched_turn = (asking && !take) || u_dut.ma_state_q == 2'd2;
  for (genvar g = 0; g < 4; g++) begin : g_wait
    localparam integer BOUND = (g == 3) ? WAIT_PROBE : WAIT_MAX;
    wire waiting = elig[g] && !above[g] && !grant[g];
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q[g] <= '0;
        own_q[g]  <= '0;
      end else begin
        wait_q[g] <= waiting ? wait_q[g] + 1'b1 : '0;
        own_q[g]  <= !waiting ? '0 : (sched_turn ? own_q[g] : own_q[g] + 1'b1);
      end
    end

    always_comb begin
      if (run) begin
        assert (wait_q[g] <= CNT_W'(BOUND));
        assert (own_q[g] <= CNT_W'(2));
        assert (flight_time_q <= CNT_W'(RUN_MAX + 1));
      end
    end
  end

  // PROBE ALLOWANCE
  // With the allowance's level kept, a charge never takes it below zero. The
  // level always covers what the probe in flight may still be charged, which
  // is the invariant that carries the proof.
`ifdef ALLOW_PROOF
  always_comb begin
    if (run) begin
      assert (!u_dut.u_allow.al_level_q[ALLOW_LEVEL_W+ALLOW_FRAC]);
      assert (u_dut.u_allow.al_level_q >= $signed({1'b0, u_dut.u_allow.al_left_q, ALLOW_FRAC'(0)}));
    end
  end
`endif

  // A probe is taken only with the allowance covering it and the sequencer
  // idle, and never once pm_close is up
  always_comb begin
    if (run) begin
      assert (!dt_op_ready || (u_dut.al_ok && sq_idle && !pm_close));
      assert (!ma_hold || (u_dut.ma_state_q == 2'd1 && u_dut.ma_owner_q == 2'd3 && !ma_valid));
    end
  end

  // REACHABILITY
  logic hold_q;
  always_ff @(posedge clk) hold_q <= ma_hold;

  always_ff @(posedge clk) begin
    if (run) begin
      cover (dt_op_ready && hold_q);
      cover (u_dut.withdraw && u_dut.ma_owner_q == 2'd3 && pm_close);
      cover (wait_q[3] == CNT_W'(WAIT_PROBE) && dt_op_ready);
      cover (wait_q[2] == CNT_W'(WAIT_MAX) && mt_ready);
      cover (wait_q[0] == CNT_W'(WAIT_MAX) && pm_op_ready);
      cover (flight_time_q == CNT_W'(RUN_MAX + 1));
      cover (u_dut.withdraw && u_dut.slot_blocked);
      cover (u_dut.withdraw && u_dut.ma_owner_q == 2'd3 && tr_lock);
      cover (tr_op_ready && dt_op_valid && !tr_lock);
      cover (done == 4'b0100 && grant == 4'd0 && elig == 4'b1111);
      cover (dt_res_valid && dt_res_bad);
      cover (dt_res_valid && !dt_res_bad && dt_res_pass != '0);
    end
  end

endmodule
