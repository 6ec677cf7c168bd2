// Power manager for the SoC sleep handshake, device sleep and wake, and the wake and verify on enable.
module els_pwr (
    clk,
    rst_n,
    pwr_req,
    pwr_ack,
    rg_pwr_mode,
    rg_cs_en,
    rg_cs_wake_time,
    sp_idle,
    xp_idle,
    ch_idle,
    tr_busy,
    rg_hold,
    pm_close,
    pm_hold,
    pm_block,
    pm_xip_flush,
    pm_op_valid,
    pm_op_ready,
    pm_op_kind,
    pm_op_cs,
    pm_op_tmpl,
    pm_op_done,
    pm_apply,
    pm_vf_req,
    dt_applied,
    tr_vf_done,
    tr_vf_fail,
    tr_vf_bad,
    cm_wake_req,
    cm_wake_verify,
    pm_wake_done,
    rg_mt_valid,
    ch_mt_ready,
    rg_mt_kind,
    rg_mt_cs,
    ch_mt_done,
    pm_state,
    pm_retrained,
    pm_vf_fail_evt,
    pm_wake_err_evt
);

  `include "els_defs.vh"

  localparam integer PH_W = 3;
  localparam [PH_W-1:0] PH_RUN = 3'd0;
  localparam [PH_W-1:0] PH_DRAIN = 3'd1;
  localparam [PH_W-1:0] PH_ENTER = 3'd2;
  localparam [PH_W-1:0] PH_SLEEP = 3'd3;
  localparam [PH_W-1:0] PH_EXIT = 3'd4;

  localparam integer ARB_W = 2;
  localparam [ARB_W-1:0] ARB_IDLE = 2'd0;
  localparam [ARB_W-1:0] ARB_ISSUE = 2'd1;
  localparam [ARB_W-1:0] ARB_WAIT = 2'd2;

  input wire clk;
  input wire rst_n;

  // SOC HANDSHAKE
  input wire pwr_req;  // asynchronous
  output reg pwr_ack;

  // ACTIVE CONFIGURATION
  input wire [NUM_CS-1:0] rg_pwr_mode;
  input wire [NUM_CS-1:0] rg_cs_en;
  input wire [NUM_CS*WAKE_TIME_W-1:0] rg_cs_wake_time;

  // DRAIN
  input wire sp_idle;
  input wire xp_idle;
  input wire [NUM_CH-1:0] ch_idle;
  input wire [NUM_CS-1:0] tr_busy;  // a training, verify or switch of the CS queued or running
  input wire [NUM_CH-1:0] rg_hold;  // a commit holds the channel
  output reg pm_close;
  output reg [NUM_CH-1:0] pm_hold;
  output wire [NUM_CS-1:0] pm_block;
  output reg pm_xip_flush;  // every XIP line goes stale

  // DEVICE OPS, ONE PORT PER CHANNEL
  output reg [NUM_CH-1:0] pm_op_valid;
  input wire [NUM_CH-1:0] pm_op_ready;
  output reg [NUM_CH*OP_KIND_W-1:0] pm_op_kind;
  output reg [NUM_CH-1:0] pm_op_cs;
  output reg [NUM_CH*TMPL_IDX_W-1:0] pm_op_tmpl;
  input wire [NUM_CH-1:0] pm_op_done;

  // WAKE VERIFY
  output wire [NUM_CS-1:0] pm_apply;
  output wire [NUM_CS-1:0] pm_vf_req;
  input wire [NUM_CS-1:0] dt_applied;  // no whole offset owed, straight from the trackers
  input wire [NUM_CS-1:0] tr_vf_done;
  input wire [NUM_CS-1:0] tr_vf_fail;  // read with tr_vf_done
  input wire [NUM_CS-1:0] tr_vf_bad;  // read with tr_vf_done

  // ENABLE WAKE AND VERIFY FROM THE COMMIT
  input wire [NUM_CS-1:0] cm_wake_req;
  input wire [NUM_CS-1:0] cm_wake_verify;  // read with cm_wake_req, live codes VALID
  output wire [NUM_CS-1:0] pm_wake_done;

  // MNT OPS, OBSERVED FOR WAKE PULSES
  input wire [NUM_CH-1:0] rg_mt_valid;
  input wire [NUM_CH-1:0] ch_mt_ready;
  input wire [NUM_CH*OP_KIND_W-1:0] rg_mt_kind;
  input wire [NUM_CH-1:0] rg_mt_cs;
  input wire [NUM_CH-1:0] ch_mt_done;

  // STATUS
  output wire [NUM_CS*PWR_STATE_W-1:0] pm_state;
  output wire [NUM_CS-1:0] pm_retrained;
  output wire [NUM_CS-1:0] pm_vf_fail_evt;
  output wire [NUM_CS-1:0] pm_wake_err_evt;

  integer ch;
  genvar cs;

  // REQUEST SYNCHRONIZER
  wire pm_req_s;

  els_sync2 u_req_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (pwr_req),
      .q    (pm_req_s)
  );

  // PER-CS ENGINES
  reg [PH_W-1:0] pm_phase_q;
  reg [NUM_CS-1:0] pm_go_sleep;
  reg [NUM_CS-1:0] pm_go_wake;
  reg [NUM_CS-1:0] pm_mnt_wake;
  reg [NUM_CS-1:0] pm_cs_op_done;
  reg [NUM_CS-1:0] pm_vf_grant;
  wire [NUM_CS-1:0] pm_cs_op_req;
  wire [NUM_CS*OP_KIND_W-1:0] pm_cs_op_kind;
  wire [NUM_CS*TMPL_IDX_W-1:0] pm_cs_op_tmpl;
  wire [NUM_CS-1:0] pm_vf_want;
  wire [NUM_CS-1:0] pm_quiet;
  wire [NUM_CS-1:0] pm_entering;
  wire [NUM_CS-1:0] pm_asleep;
  wire [NUM_CS-1:0] pm_awake;
  wire pm_enable_ok = (pm_phase_q == PH_RUN);

  generate
    for (cs = 0; cs < NUM_CS; cs = cs + 1) begin : g_cs
      els_pwr_cs u_cs (
          .clk            (clk),
          .rst_n          (rst_n),
          .cs_go_sleep    (pm_go_sleep[cs]),
          .cs_go_wake     (pm_go_wake[cs]),
          .cs_sleep_hs    (rg_pwr_mode[cs]),
          .cs_en          (rg_cs_en[cs]),
          .cs_wake_time   (rg_cs_wake_time[cs*WAKE_TIME_W+:WAKE_TIME_W]),
          .cs_enable_ok   (pm_enable_ok),
          .cm_wake_req    (cm_wake_req[cs]),
          .cm_wake_verify (cm_wake_verify[cs]),
          .cs_mnt_wake    (pm_mnt_wake[cs]),
          .cs_op_req      (pm_cs_op_req[cs]),
          .cs_op_kind     (pm_cs_op_kind[cs*OP_KIND_W+:OP_KIND_W]),
          .cs_op_tmpl     (pm_cs_op_tmpl[cs*TMPL_IDX_W+:TMPL_IDX_W]),
          .cs_op_done     (pm_cs_op_done[cs]),
          .cs_vf_want     (pm_vf_want[cs]),
          .cs_vf_grant    (pm_vf_grant[cs]),
          .cs_vf_req      (pm_vf_req[cs]),
          .dt_applied     (dt_applied[cs]),
          .tr_vf_done     (tr_vf_done[cs]),
          .tr_vf_fail     (tr_vf_fail[cs]),
          .tr_vf_bad      (tr_vf_bad[cs]),
          .cs_state       (pm_state[cs*PWR_STATE_W+:PWR_STATE_W]),
          .cs_block       (pm_block[cs]),
          .cs_apply       (pm_apply[cs]),
          .cs_quiet       (pm_quiet[cs]),
          .cs_entering    (pm_entering[cs]),
          .cs_asleep      (pm_asleep[cs]),
          .cs_awake       (pm_awake[cs]),
          .cs_wake_done   (pm_wake_done[cs]),
          .cs_retrained   (pm_retrained[cs]),
          .cs_vf_fail_evt (pm_vf_fail_evt[cs]),
          .cs_wake_err_evt(pm_wake_err_evt[cs])
      );
    end
  endgenerate

  // MNT WAKE PULSES
  // The wake time of a firmware pulse starts when its op has ended
  reg [NUM_CH-1:0] pm_mt_flight_q;
  reg [NUM_CH-1:0] pm_mt_cs_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_mt_flight_q <= {NUM_CH{1'b0}};
      pm_mt_cs_q <= {NUM_CH{1'b0}};
    end else begin
      for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
        if (rg_mt_valid[ch] && ch_mt_ready[ch]) begin
          pm_mt_flight_q[ch] <= (rg_mt_kind[ch*OP_KIND_W+:OP_KIND_W] == OP_WAKE);
          pm_mt_cs_q[ch] <= rg_mt_cs[ch];
        end else if (ch_mt_done[ch]) begin
          pm_mt_flight_q[ch] <= 1'b0;
        end
      end
    end
  end

  always @* begin
    pm_mnt_wake = {NUM_CS{1'b0}};
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
      if (pm_mt_flight_q[ch] && ch_mt_done[ch]) begin
        pm_mnt_wake[{ch[0], pm_mt_cs_q[ch]}] = 1'b1;
      end
    end
  end

  // HANDSHAKE PHASES
  // Idle is trusted only when seen in two cycles in a row with the ports already closed,
  // because a transfer accepted in the last open cycle reaches the idle inputs one cycle late.
  wire pm_all_idle = sp_idle && xp_idle && (&ch_idle) && !(|tr_busy) && (&pm_quiet) &&
      !(|pm_mt_flight_q) && !(|rg_hold);
  reg pm_idle_seen_q;
  reg [PH_W-1:0] pm_phase_d;
  wire pm_drained = (pm_phase_q == PH_DRAIN) && pm_idle_seen_q && pm_all_idle;

  always @* begin
    pm_phase_d  = pm_phase_q;
    pm_go_sleep = {NUM_CS{1'b0}};
    pm_go_wake  = {NUM_CS{1'b0}};
    case (pm_phase_q)
      PH_RUN: begin
        if (pm_req_s) begin
          pm_phase_d = PH_DRAIN;
        end
      end
      PH_DRAIN: begin
        if (pm_drained) begin
          pm_phase_d  = PH_ENTER;
          pm_go_sleep = rg_cs_en & pm_awake;
        end
      end
      PH_ENTER: begin
        if (!(|pm_entering)) begin
          pm_phase_d = PH_SLEEP;
        end
      end
      PH_SLEEP: begin
        if (!pm_req_s) begin
          pm_phase_d = PH_EXIT;
          pm_go_wake = pm_asleep;
        end
      end
      PH_EXIT: begin
        if (&pm_quiet) begin
          pm_phase_d = pm_req_s ? PH_DRAIN : PH_RUN;
        end
      end
      default: pm_phase_d = PH_RUN;
    endcase
  end

  // PHASE REGISTERS AND XIP FLUSH FOR DEEP POWER-DOWN
  // The device loses its contents, so the XIP lines go stale before the first entry op is
  // offered. The port is idle by then and every line is freed at once.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_phase_q <= PH_RUN;
      pm_idle_seen_q <= 1'b0;
      pwr_ack <= 1'b0;
      pm_close <= 1'b0;
      pm_hold <= {NUM_CH{1'b0}};
      pm_xip_flush <= 1'b0;
    end else begin
      pm_phase_q <= pm_phase_d;
      pm_idle_seen_q <= (pm_phase_q == PH_DRAIN) && pm_all_idle;
      pwr_ack <= (pm_phase_d == PH_SLEEP) || (pm_phase_d == PH_EXIT);
      pm_close <= (pm_phase_d != PH_RUN);
      pm_hold <= {NUM_CH{(pm_phase_d == PH_ENTER) || (pm_phase_d == PH_SLEEP) ||
          (pm_phase_d == PH_EXIT)}};
      pm_xip_flush <= |(pm_go_sleep & ~rg_pwr_mode);
    end
  end

  // OP PORT PER CHANNEL
  // The two CS of a channel take turns, lower CS first, and each has one op at a time. The
  // other CS's op is issued in the cycle the running one ends, so the wake pulses go out back
  // to back (the channel adds the CS# high time). The owner's request is still up in that
  // cycle and is skipped, because no CS asks for two ops in a row.
  reg [NUM_CH*ARB_W-1:0] pm_arb_q;
  reg [NUM_CH-1:0] pm_owner_q;
  reg [NUM_CH-1:0] pm_pick;
  reg [NUM_CH-1:0] pm_take;
  reg [NUM_CH-1:0] pm_finish;

  always @* begin
    pm_cs_op_done = {NUM_CS{1'b0}};
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
      pm_finish[ch] = pm_op_done[ch] && ((pm_arb_q[ch*ARB_W+:ARB_W] == ARB_WAIT) ||
          ((pm_arb_q[ch*ARB_W+:ARB_W] == ARB_ISSUE) && pm_op_ready[ch]));
      pm_cs_op_done[{ch[0], pm_owner_q[ch]}] = pm_finish[ch];
      if (pm_arb_q[ch*ARB_W+:ARB_W] == ARB_IDLE) begin
        pm_pick[ch] = !pm_cs_op_req[2*ch];
        pm_take[ch] = |pm_cs_op_req[2*ch+:CS_PER_CH];
      end else begin
        pm_pick[ch] = !pm_owner_q[ch];
        pm_take[ch] = pm_finish[ch] && pm_cs_op_req[{ch[0], !pm_owner_q[ch]}];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_arb_q <= {NUM_CH{ARB_IDLE}};
      pm_owner_q <= {NUM_CH{1'b0}};
      pm_op_valid <= {NUM_CH{1'b0}};
      pm_op_kind <= {NUM_CH * OP_KIND_W{1'b0}};
      pm_op_cs <= {NUM_CH{1'b0}};
      pm_op_tmpl <= {NUM_CH * TMPL_IDX_W{1'b0}};
    end else begin
      for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
        if (pm_take[ch]) begin
          pm_arb_q[ch*ARB_W+:ARB_W] <= ARB_ISSUE;
          pm_owner_q[ch] <= pm_pick[ch];
          pm_op_valid[ch] <= 1'b1;
          pm_op_cs[ch] <= pm_pick[ch];
          pm_op_kind[ch*OP_KIND_W+:OP_KIND_W] <=
              pm_cs_op_kind[{ch[0], pm_pick[ch]}*OP_KIND_W+:OP_KIND_W];
          pm_op_tmpl[ch*TMPL_IDX_W+:TMPL_IDX_W] <=
              pm_cs_op_tmpl[{ch[0], pm_pick[ch]}*TMPL_IDX_W+:TMPL_IDX_W];
        end else begin
          case (pm_arb_q[ch*ARB_W+:ARB_W])
            ARB_ISSUE: begin
              if (pm_op_ready[ch]) begin
                pm_op_valid[ch] <= 1'b0;
                pm_arb_q[ch*ARB_W+:ARB_W] <= pm_op_done[ch] ? ARB_IDLE : ARB_WAIT;
              end
            end
            ARB_WAIT: begin
              if (pm_op_done[ch]) begin
                pm_arb_q[ch*ARB_W+:ARB_W] <= ARB_IDLE;
              end
            end
            default: pm_arb_q[ch*ARB_W+:ARB_W] <= ARB_IDLE;
          endcase
        end
      end
    end
  end

  // VERIFY TURNS
  // The training engine verifies one CS per channel at a time, so the second CS waits here.
  // It is granted in the cycle the first one's done arrives, to keep the second re-lock short.
  reg [NUM_CH-1:0] pm_vf_free;
  always @* begin
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
      pm_vf_free[ch] = !(|(pm_vf_req[2*ch+:CS_PER_CH] & ~tr_vf_done[2*ch+:CS_PER_CH]));
      pm_vf_grant[2*ch] = pm_vf_want[2*ch] && pm_vf_free[ch];
      pm_vf_grant[2*ch+1] = pm_vf_want[2*ch+1] && !pm_vf_want[2*ch] && pm_vf_free[ch];
    end
  end

endmodule
