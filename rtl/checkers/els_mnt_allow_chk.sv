// Assertions for the probe allowance, with each probe's channel time measured again at the pins.
module els_mnt_allow_chk (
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
    al_level,
    al_level_q,
    al_cap_q,
    al_room_q,
    charge,
    phy_cs_n,
    phy_ck_en,
    phy_rx_valid
);

  `include "els_defs.vh"

  localparam integer LEVEL_W = ALLOW_LEVEL_W + ALLOW_FRAC + 1;
  localparam integer T_W = 12;
  localparam integer RX_MAX = 31;
  localparam integer DRAIN = 5;

  input logic clk;
  input logic rst_n;
  input logic [ALLOW_SHARE_W-1:0] cfg_allow_share;
  input logic [CS_PER_CH-1:0] cfg_en;
  input logic [CS_PER_CH*LAT_W-1:0] cfg_lat;
  input logic [CS_PER_CH-1:0] cfg_ck_div;
  input logic [CS_PER_CH*CS_MAX_W-1:0] cfg_cs_max;
  input logic [CS_PER_CH*CS_HMIN_W-1:0] cfg_hmin;
  input logic al_cs;
  input logic al_grant;
  input logic al_ok;
  input logic [ALLOW_LEVEL_W-1:0] al_level;
  input logic signed [LEVEL_W-1:0] al_level_q;
  input logic [8:0] al_cap_q;
  input logic al_room_q;
  input logic charge;
  input logic [CS_PER_CH-1:0] phy_cs_n;
  input logic phy_ck_en;
  input logic phy_rx_valid;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // BOUND OF A PROBE, FROM THE SPECIFICATION
  int unsigned bound[CS_PER_CH];
  for (genvar g = 0; g < CS_PER_CH; g++) begin : g_bound
    wire [15:0] k = cfg_ck_div[g] ? 16'd4 : 16'd2;
    wire [15:0] lat = {{(16 - LAT_W) {1'b0}}, cfg_lat[g*LAT_W+:LAT_W]};
    wire [15:0] limit = (2 * lat + CA_PERIODS_MAX + 6) * k + 1;
    wire [15:0] cs_max = {{(16 - CS_MAX_W) {1'b0}}, cfg_cs_max[g*CS_MAX_W+:CS_MAX_W]};
    assign bound[g] = ((cs_max < limit) ? cs_max : limit) + RX_MAX + DRAIN - k;
  end

  // The unit forms bounds and the cap over four cycles, so a grant is checked against the
  // specification only once the configuration has been steady that long
  localparam integer CFG_W = CS_PER_CH * (1 + LAT_W + 1 + CS_MAX_W + CS_HMIN_W);
  wire [CFG_W-1:0] cfg_now = {cfg_en, cfg_lat, cfg_ck_div, cfg_cs_max, cfg_hmin};
  logic [CFG_W-1:0] cfg_q;
  logic [3:0] steady_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_q <= '0;
      steady_q <= '0;
    end else begin
      cfg_q <= cfg_now;
      steady_q <= (cfg_now != cfg_q) ? '0 : ((steady_q == 4'd15) ? steady_q : steady_q + 1'b1);
    end
  end
  wire steady = (steady_q >= 4'd6) && (cfg_now == cfg_q);

  wire [ALLOW_LEVEL_W-1:0] whole = al_level_q[ALLOW_FRAC+:ALLOW_LEVEL_W];

  // LEVEL
  a_never_negative :
  assert property (!al_level_q[LEVEL_W-1]);
  a_level_read :
  assert property (al_level == whole);
  a_grant_ok :
  assert property (al_grant |-> al_ok);
  a_no_probe_without_allowance :
  assert property (al_grant && steady |-> whole >= bound[al_cs]);
  // A level gathered under a larger cap is kept when the cap falls, so the cap is checked only
  // while it holds or grows
  a_cap :
  assert property (al_room_q && (al_cap_q >= $past(al_cap_q)) |-> whole <= al_cap_q);
  a_grows_below_cap :
  assert property (steady && al_level_q > $past(al_level_q) |-> $past(whole) <= al_cap_q);
  a_accrues :
  assert property (!charge && al_room_q |=> al_level_q == $past(al_level_q) + $past(cfg_allow_share));

  wire [31:0] bound_en0 = cfg_en[0] ? bound[0] : 0;
  wire [31:0] bound_en1 = cfg_en[1] ? bound[1] : 0;
  wire [31:0] cap_expect = (bound_en0 > bound_en1) ? bound_en0 : bound_en1;
  a_cap_value :
  assert property (steady |-> al_cap_q == cap_expect);

  // CHANNEL TIME OF A PROBE
  // From the probe's CS# fall until both CS# have been high for max(HMIN, 1) cycles and the
  // last word is DRAIN cycles back, or until the next CS# fall
  typedef enum logic [1:0] {
    M_IDLE,
    M_WAIT,
    M_LOW,
    M_HIGH
  } meas_e;
  meas_e meas_q;
  logic [T_W-1:0] now_q;
  logic [T_W-1:0] fall_q;
  logic [T_W-1:0] rise_q;
  logic [T_W-1:0] last_q;
  logic [5:0] owed_q;
  logic probe_cs_q;
  int unsigned bound_q;
  logic [T_W-1:0] charged_q;
  logic [T_W-1:0] measured_q;
  logic check_q;
  logic [1:0] settle_q;

  wire cs_low = !(&phy_cs_n);
  wire [CS_HMIN_W-1:0] hmin = cfg_hmin[probe_cs_q*CS_HMIN_W+:CS_HMIN_W];
  wire [CS_HMIN_W-1:0] hmin_one = (hmin == '0) ? 1 : hmin;
  wire [T_W-1:0] hold = {{(T_W - CS_HMIN_W) {1'b0}}, hmin_one};
  wire [T_W-1:0] since_last = now_q - last_q;
  wire words_back = (owed_q == '0) && !phy_ck_en && (since_last >= DRAIN);
  wire high_long = (now_q - rise_q >= hold);
  wire meas_end = (meas_q == M_HIGH) && (cs_low || (words_back && high_long));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meas_q <= M_IDLE;
      now_q <= '0;
      fall_q <= '0;
      rise_q <= '0;
      last_q <= '0;
      owed_q <= '0;
      probe_cs_q <= 1'b0;
      bound_q <= 0;
      charged_q <= '0;
      measured_q <= '0;
      check_q <= 1'b0;
      settle_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      owed_q <= owed_q + phy_ck_en - phy_rx_valid;
      if (phy_rx_valid) last_q <= now_q;
      check_q <= 1'b0;
      if (charge) charged_q <= charged_q + 1'b1;
      case (meas_q)
        M_IDLE: begin
          if (al_grant) begin
            meas_q <= M_WAIT;
            probe_cs_q <= al_cs;
            bound_q <= bound[al_cs];
            charged_q <= '0;
          end
        end
        M_WAIT: begin
          if (cs_low) begin
            meas_q <= M_LOW;
            fall_q <= now_q;
          end
        end
        M_LOW: begin
          if (!cs_low) begin
            meas_q <= M_HIGH;
            rise_q <= now_q;
          end
        end
        default: begin
          if (meas_end) begin
            meas_q <= M_IDLE;
            measured_q <= now_q - fall_q;
            settle_q <= 2'd2;
          end
        end
      endcase
      // the last charge lands one cycle after the window
      if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
        check_q  <= (settle_q == 2'd1);
      end
    end
  end

  wire [T_W-1:0] running = now_q - fall_q + 1'b1;

  a_time_within_bound :
  assert property ((meas_q == M_LOW || (meas_q == M_HIGH && !meas_end)) && steady |->
      running <= bound_q);
  a_charged_as_measured :
  assert property (check_q |-> charged_q == measured_q);
  a_one_probe_at_a_time :
  assert property (al_grant |-> meas_q == M_IDLE);

  c_probe_measured :
  cover property (check_q);
  // A probe's time ended by the CS# high minimum: its last word was back the cycle before,
  // while CS# had not yet been high for the minimum
  c_probe_high_min :
  cover property (meas_end && !cs_low && $past(meas_q == M_HIGH && words_back && !high_long));
  c_level_at_cap :
  cover property (!al_room_q && whole == al_cap_q);

endmodule

bind els_mnt_allow els_mnt_allow_chk u_chk (.*);
