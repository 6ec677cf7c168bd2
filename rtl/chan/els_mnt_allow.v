// Probe allowance of one channel: accrues a share of every cycle and pays for each tracker probe.
module els_mnt_allow (
    clk,
    rst_n,
    cfg_allow_share,
    cfg_en,
    cfg_lat,
    cfg_ck_div,
    cfg_cs_max,
    cfg_hmin,
    al_cs,
    al_grant,
    al_ok,
    al_probe_cs_max,
    al_level,
    phy_cs_n,
    phy_ck_en,
    phy_rx_valid
);

  `include "els_defs.vh"

  localparam integer BOUND_W = 9;  // cycles of one probe's bound
  localparam integer LEVEL_W = ALLOW_LEVEL_W + ALLOW_FRAC + 1;  // signed, so a fault shows
  localparam integer OUT_W = 5;  // periods whose word has not returned
  localparam integer WAIT_W = 3;
  localparam integer HI_W = CS_HMIN_W;

  // A probe reads four data periods. Its CS# limit allows the longest CA phase, both latency
  // counts and two spare periods for RWDS pauses.
  localparam integer PROBE_PERIODS = CA_PERIODS_MAX + 4 + 2;
  // After CS# rises the last word can take the longest receive delay less one period, and the
  // read path is drained DRAIN cycles after it.
  localparam integer RX_MAX = (1 << RXDLY_W) - 1;
  localparam integer DRAIN = 5;
  localparam integer TAIL_K2_INT = RX_MAX + DRAIN - 2;
  localparam integer TAIL_K4_INT = RX_MAX + DRAIN - 4;
  localparam integer WAIT_DONE_INT = DRAIN - 1;
  localparam [BOUND_W-1:0] TAIL_K2 = TAIL_K2_INT[BOUND_W-1:0];
  localparam [BOUND_W-1:0] TAIL_K4 = TAIL_K4_INT[BOUND_W-1:0];
  localparam [WAIT_W-1:0] WAIT_DONE = WAIT_DONE_INT[WAIT_W-1:0];
  localparam integer PER_W = LAT_W + 2;  // periods of a probe's CS# limit

  localparam [1:0] AL_IDLE = 2'd0;
  localparam [1:0] AL_GRANTED = 2'd1;  // waiting for the probe's CS# to fall
  localparam [1:0] AL_CHARGE = 2'd2;

  input wire clk;
  input wire rst_n;

  // CONFIGURATION
  input wire [ALLOW_SHARE_W-1:0] cfg_allow_share;
  input wire [CS_PER_CH-1:0] cfg_en;
  input wire [CS_PER_CH*LAT_W-1:0] cfg_lat;
  input wire [CS_PER_CH-1:0] cfg_ck_div;
  input wire [CS_PER_CH*CS_MAX_W-1:0] cfg_cs_max;
  input wire [CS_PER_CH*CS_HMIN_W-1:0] cfg_hmin;

  // GRANT
  input wire al_cs;  // CS of the probe offered
  input wire al_grant;
  output wire al_ok;
  output wire [CS_MAX_W-1:0] al_probe_cs_max;  // CS# limit of the probe granted last
  output wire [ALLOW_LEVEL_W-1:0] al_level;

  // PHY PINS
  input wire [CS_PER_CH-1:0] phy_cs_n;
  input wire phy_ck_en;
  input wire phy_rx_valid;

  genvar g;

  // PROBE BOUNDS
  // Stage 1 forms the CS# limit of a probe from the latency and CK ratio, stage 2 holds it to
  // the CS's own limit, and stage 3 adds the wait after CS# rises. The CS# limit given to the
  // sequencer is the one of stage 3, so that it always matches the bound.
  reg [CS_PER_CH*CS_MAX_W-1:0] al_limit_s1;
  reg [CS_PER_CH*CS_MAX_W-1:0] al_cs_max_s2;
  reg [CS_PER_CH*BOUND_W-1:0] al_bound_s3;
  reg [CS_PER_CH*CS_MAX_W-1:0] al_cs_max_s3;
  reg [BOUND_W-1:0] al_cap_q;

  generate
    for (g = 0; g < CS_PER_CH; g = g + 1) begin : g_bound
      wire [PER_W-1:0] periods = {1'b0, cfg_lat[g*LAT_W+:LAT_W], 1'b0} + PROBE_PERIODS[PER_W-1:0];
      wire [CS_MAX_W-1:0] limit = cfg_ck_div[g] ? {{(CS_MAX_W - PER_W - 2) {1'b0}}, periods, 2'b01} :
          {{(CS_MAX_W - PER_W - 1) {1'b0}}, periods, 1'b1};
      wire [CS_MAX_W-1:0] cs_max = cfg_cs_max[g*CS_MAX_W+:CS_MAX_W];
      wire [CS_MAX_W-1:0] held = al_limit_s1[g*CS_MAX_W+:CS_MAX_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          al_limit_s1[g*CS_MAX_W+:CS_MAX_W] <= {CS_MAX_W{1'b0}};
          al_cs_max_s2[g*CS_MAX_W+:CS_MAX_W] <= {CS_MAX_W{1'b0}};
          al_bound_s3[g*BOUND_W+:BOUND_W] <= {BOUND_W{1'b1}};
          al_cs_max_s3[g*CS_MAX_W+:CS_MAX_W] <= {CS_MAX_W{1'b0}};
        end else begin
          al_limit_s1[g*CS_MAX_W+:CS_MAX_W] <= limit;
          al_cs_max_s2[g*CS_MAX_W+:CS_MAX_W] <= (cs_max < held) ? cs_max : held;
          al_bound_s3[g*BOUND_W+:BOUND_W] <= al_cs_max_s2[g*CS_MAX_W+:BOUND_W] +
              (cfg_ck_div[g] ? TAIL_K4 : TAIL_K2);
          al_cs_max_s3[g*CS_MAX_W+:CS_MAX_W] <= al_cs_max_s2[g*CS_MAX_W+:CS_MAX_W];
        end
      end
    end
  endgenerate

  // The cap is the largest bound of an enabled CS, so one probe can always be paid for and a
  // full allowance pays for no second probe at once
  wire [BOUND_W-1:0] bound0 = cfg_en[0] ? al_bound_s3[0+:BOUND_W] : {BOUND_W{1'b0}};
  wire [BOUND_W-1:0] bound1 = cfg_en[1] ? al_bound_s3[BOUND_W+:BOUND_W] : {BOUND_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_cap_q <= {BOUND_W{1'b0}};
    end else begin
      al_cap_q <= (bound0 > bound1) ? bound0 : bound1;
    end
  end

  // CHANNEL TIME OF A PROBE
  // It runs from the probe's CS# fall until CS# has been high for max(HMIN, 1) cycles and the
  // last word is DRAIN cycles back, or until the next CS# fall if that comes first.
  reg [1:0] al_state_q;
  reg al_cs_q;
  reg [CS_MAX_W-1:0] al_probe_cs_max_q;
  reg [OUT_W-1:0] al_out_q;
  reg [WAIT_W-1:0] al_wait_q;
  reg [HI_W-1:0] al_hi_q;
  reg al_rose_q;  // CS# has risen since the probe's fall
  reg al_charge_q;
  reg [BOUND_W-1:0] al_left_q;
  reg [CS_PER_CH-1:0] al_ok_q;
  reg [CS_PER_CH*BOUND_W-1:0] al_ok_bound_q;  // bound each test was made against
  reg [CS_PER_CH*CS_MAX_W-1:0] al_ok_cs_max_q;  // and the CS# limit of that bound

  wire cs_low = !(&phy_cs_n);
  wire [HI_W-1:0] hmin = cfg_hmin[al_cs_q*CS_HMIN_W+:CS_HMIN_W];
  wire [HI_W-1:0] hold_min = (hmin == {HI_W{1'b0}}) ? {{(HI_W - 1) {1'b0}}, 1'b1} : hmin;
  wire words_done = (al_wait_q >= WAIT_DONE);
  wire time_end = (al_hi_q >= hold_min) && words_done;
  wire fall = (al_state_q == AL_GRANTED) && cs_low;
  wire next_fall = (al_state_q == AL_CHARGE) && al_rose_q && cs_low;
  wire window = fall || ((al_state_q == AL_CHARGE) && !time_end && !next_fall);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_out_q <= {OUT_W{1'b0}};
      al_wait_q <= {WAIT_W{1'b1}};
      al_hi_q <= {HI_W{1'b1}};
      al_state_q <= AL_IDLE;
      al_cs_q <= 1'b0;
      al_probe_cs_max_q <= {CS_MAX_W{1'b0}};
      al_rose_q <= 1'b0;
    end else begin
      case ({
        phy_ck_en, phy_rx_valid
      })
        2'b10:   al_out_q <= al_out_q + 1'b1;
        2'b01:   al_out_q <= al_out_q - 1'b1;
        default: al_out_q <= al_out_q;
      endcase
      if (phy_ck_en || phy_rx_valid || (al_out_q != {OUT_W{1'b0}})) begin
        al_wait_q <= {WAIT_W{1'b0}};
      end else if (al_wait_q != {WAIT_W{1'b1}}) begin
        al_wait_q <= al_wait_q + 1'b1;
      end
      if (cs_low) begin
        al_hi_q <= {HI_W{1'b0}};
      end else if (al_hi_q != {HI_W{1'b1}}) begin
        al_hi_q <= al_hi_q + 1'b1;
      end
      case (al_state_q)
        AL_IDLE: begin
          if (al_grant) begin
            al_state_q <= AL_GRANTED;
            al_cs_q <= al_cs;
            al_probe_cs_max_q <= al_ok_cs_max_q[al_cs*CS_MAX_W+:CS_MAX_W];
          end
        end
        AL_GRANTED: begin
          if (cs_low) begin
            al_state_q <= AL_CHARGE;
            al_rose_q  <= 1'b0;
          end
        end
        AL_CHARGE: begin
          if (!cs_low) begin
            al_rose_q <= 1'b1;
          end
          if (time_end || next_fall) begin
            al_state_q <= AL_IDLE;
          end
        end
        default: al_state_q <= AL_IDLE;
      endcase
    end
  end

  // LEVEL
  // A charge is one whole cycle for each cycle of the window, taken one cycle later and never
  // more than the bound paid for at the grant. The cap test uses the level of the cycle before,
  // which keeps the compare off the adder, so the level may pass the cap by two shares.
  reg signed [LEVEL_W-1:0] al_level_q;
  reg al_room_q;

  wire [ALLOW_LEVEL_W-1:0] level_whole = al_level_q[ALLOW_FRAC+:ALLOW_LEVEL_W];
  wire charge = al_charge_q && (al_left_q != {BOUND_W{1'b0}});
  wire [ALLOW_SHARE_W-1:0] gain = al_room_q ? cfg_allow_share : {ALLOW_SHARE_W{1'b0}};
  // share minus one cycle when charged, formed without a subtractor
  wire [ALLOW_FRAC+1:0] step = {{2{charge}}, {(ALLOW_FRAC - ALLOW_SHARE_W) {1'b0}}, gain};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      al_charge_q <= 1'b0;
      al_left_q   <= {BOUND_W{1'b0}};
      al_level_q  <= {LEVEL_W{1'b0}};
      al_room_q   <= 1'b0;
    end else begin
      al_charge_q <= window;
      if (al_grant && (al_state_q == AL_IDLE)) begin
        al_left_q <= al_ok_bound_q[al_cs*BOUND_W+:BOUND_W];
      end else if ((al_state_q == AL_IDLE) && !al_charge_q) begin
        al_left_q <= {BOUND_W{1'b0}};
      end else if (charge) begin
        al_left_q <= al_left_q - 1'b1;
      end
      al_level_q <= al_level_q + {{(LEVEL_W - ALLOW_FRAC - 2) {step[ALLOW_FRAC+1]}}, step};
      al_room_q  <= (level_whole < {{(ALLOW_LEVEL_W - BOUND_W) {1'b0}}, al_cap_q});
    end
  end

  // GRANT TEST
  // Registered per CS with the bound it was made against, which keeps the compare off the
  // arbiter's offer. Outside a probe the level only grows, so a test a cycle old still holds,
  // and the grant pays that same bound.
  wire quiet = (al_state_q == AL_IDLE) && !al_grant && !al_charge_q && !al_level_q[LEVEL_W-1];

  generate
    for (g = 0; g < CS_PER_CH; g = g + 1) begin : g_ok
      wire [BOUND_W-1:0] bound = al_bound_s3[g*BOUND_W+:BOUND_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          al_ok_q[g] <= 1'b0;
          al_ok_bound_q[g*BOUND_W+:BOUND_W] <= {BOUND_W{1'b1}};
          al_ok_cs_max_q[g*CS_MAX_W+:CS_MAX_W] <= {CS_MAX_W{1'b0}};
        end else begin
          al_ok_q[g] <= quiet && (level_whole >= {{(ALLOW_LEVEL_W - BOUND_W) {1'b0}}, bound});
          al_ok_bound_q[g*BOUND_W+:BOUND_W] <= bound;
          al_ok_cs_max_q[g*CS_MAX_W+:CS_MAX_W] <= al_cs_max_s3[g*CS_MAX_W+:CS_MAX_W];
        end
      end
    end
  endgenerate

  // OUTPUTS
  assign al_ok = al_ok_q[al_cs];
  assign al_probe_cs_max = al_probe_cs_max_q;
  assign al_level = al_level_q[LEVEL_W-1] ? {ALLOW_LEVEL_W{1'b0}} : level_whole;

endmodule
