// Short verify of one CS: rounds of ladder probes at both edge estimates that recentre the strobe, then a centre read.
module els_train_verify (
    clk,
    rst_n,
    vf_start,
    vf_strobe,
    vf_deskew,
    vf_early_fx,
    vf_late_fx,
    vf_kref_e,
    vf_kref_l,
    vf_probe_early,
    vf_probe_late,
    vf_rd_req,
    vf_rd_strobe,
    vf_rd_deskew,
    vf_rd_done,
    tr_res_fail,
    tr_res_pass,
    tr_res_bad,
    vf_shift,
    vf_move,
    vf_done,
    vf_pass
);

  `include "els_defs.vh"

  localparam integer STATE_W = 4;
  localparam [3:0] VS_IDLE = 4'd0;
  localparam [3:0] VS_ISSUE = 4'd1;
  localparam [3:0] VS_READ = 4'd2;
  localparam [3:0] VS_READING = 4'd3;
  localparam [3:0] VS_REF = 4'd4;
  localparam [3:0] VS_ERROR = 4'd5;
  localparam [3:0] VS_SUM = 4'd6;
  localparam [3:0] VS_JUDGE = 4'd7;
  localparam [3:0] VS_MOVE = 4'd8;
  localparam [3:0] VS_WAIT = 4'd9;
  localparam [3:0] VS_NEXT = 4'd10;
  localparam [3:0] VS_CENTRE = 4'd11;
  localparam [3:0] VS_END = 4'd12;

  localparam integer ROUND_W = 2;
  localparam [ROUND_W-1:0] ROUND_LAST = 2'd3;

  // Errors and sums in taps with EDGE_FRAC fraction bits. The sum e_E + e_L is twice d.
  localparam integer ERR_W = EDGE_FX_W + 3;
  localparam integer XK_SHIFT = EDGE_FRAC - 3;  // a reading counts eighths of a tap
  localparam signed [ERR_W-1:0] SUM_ONE = 512;  // d of one tap
  localparam signed [ERR_W-1:0] SUM_ROUND = 1;  // half of the last bit of d
  localparam signed [ERR_W-1:0] EYE_MIN = 2048;  // eight taps
  localparam signed [ERR_W-1:0] MOVE_TOP = (1 <<< (EDGE_FX_W - 1)) - 1;
  localparam signed [ERR_W-1:0] MOVE_BOTTOM = -(1 <<< (EDGE_FX_W - 1));

  // The tracker must show a shift load in its probe codes within 24 cycles. The next probe
  // code is taken MOVE_WAIT + 2 cycles after vf_shift.
  localparam integer WAIT_W = 5;
  localparam [WAIT_W-1:0] MOVE_WAIT = 5'd22;

  input wire clk;
  input wire rst_n;
  input wire vf_start;

  // TRACKER STATE OF THE CS
  input wire [STROBE_W-1:0] vf_strobe;
  input wire [DESKEW_BUS_W-1:0] vf_deskew;
  input wire [EDGE_FX_W-1:0] vf_early_fx;  // E and L at full precision
  input wire [EDGE_FX_W-1:0] vf_late_fx;
  input wire [EDGE_FX_W-1:0] vf_kref_e;
  input wire [EDGE_FX_W-1:0] vf_kref_l;
  input wire [STROBE_W-1:0] vf_probe_early;  // probe codes of the tracker
  input wire [STROBE_W-1:0] vf_probe_late;

  // PATTERN READS
  output wire vf_rd_req;  // held from the read until its result
  output wire [STROBE_W-1:0] vf_rd_strobe;
  output wire [DESKEW_BUS_W-1:0] vf_rd_deskew;
  input wire vf_rd_done;
  input wire [DQ_BITS-1:0] tr_res_fail;
  input wire [DQ_BITS*PASS_CNT_W-1:0] tr_res_pass;
  input wire tr_res_bad;

  // SHIFT LOADS INTO THE TRACKER
  output wire vf_shift;
  output wire [EDGE_FX_W-1:0] vf_move;  // d, signed

  // RESULT
  output wire vf_done;
  output wire vf_pass;

  reg [STATE_W-1:0] vf_state_q;
  reg [ROUND_W-1:0] vf_round_q;
  reg vf_centre_q;  // the read in flight is the centre read
  reg vf_late_q;  // the probe in flight is the late one
  reg [STROBE_W-1:0] vf_code_q;
  reg [DESKEW_BUS_W-1:0] vf_deskew_q;
  reg [DQ_BITS-1:0] vf_use_q;
  reg [DQ_BITS*PASS_CNT_W-1:0] vf_pass_cnt_q;
  reg [DQ_BITS-1:0] vf_fail_q;
  reg vf_bad_q;
  reg signed [EDGE_FX_W-1:0] vf_edge_q;  // E or L at the result
  reg signed [EDGE_FX_W-1:0] vf_kref_q;
  reg signed [EDGE_FX_W-1:0] vf_width_edge_q;  // the other estimate, for W
  reg signed [READ_W-1:0] vf_reading_q;
  reg vf_sat_q;
  reg signed [ERR_W-1:0] vf_xk_q;
  reg signed [ERR_W-1:0] vf_err_e_q;
  reg signed [ERR_W-1:0] vf_err_l_q;
  reg vf_sat_e_q;
  reg vf_sat_l_q;
  reg signed [ERR_W-1:0] vf_sum_q;
  reg signed [ERR_W-1:0] vf_sum_up_q;  // rounding of d
  reg signed [ERR_W-1:0] vf_spread_q;  // e_L - e_E
  reg signed [ERR_W-1:0] vf_width_q;  // W = L - E
  reg [ERR_W-1:0] vf_eye_q;  // signed, W + e_L - e_E
  reg vf_settled_q;
  reg signed [EDGE_FX_W-1:0] vf_disp_q;  // d of the round
  reg vf_shift_q;
  reg signed [EDGE_FX_W-1:0] vf_move_q;
  reg [WAIT_W-1:0] vf_wait_q;
  reg vf_pass_q;
  reg vf_done_q;

  // LADDER AND READING
  wire [DESKEW_BUS_W-1:0] lad_probe_deskew;
  wire [DQ_BITS-1:0] lad_use;
  wire [READ_W-1:0] rd_reading;
  wire rd_saturated;

  els_trk_ladder u_ladder (
      .lad_deskew      (vf_deskew),
      .lad_probe_deskew(lad_probe_deskew),
      .lad_use         (lad_use)
  );

  els_trk_reading u_reading (
      .rd_late     (vf_late_q),
      .rd_code     (vf_code_q),
      .rd_pass     (vf_pass_cnt_q),
      .rd_use      (vf_use_q),
      .rd_reading  (rd_reading),
      .rd_saturated(rd_saturated)
  );

  // ARITHMETIC
  wire signed [ERR_W-1:0] reading_fx = $signed(
      {{(ERR_W - READ_W - XK_SHIFT) {vf_reading_q[READ_W-1]}}, vf_reading_q, {XK_SHIFT{1'b0}}}
  );
  wire signed [ERR_W-1:0] kref_wide = $signed(
      {{(ERR_W - EDGE_FX_W) {vf_kref_q[EDGE_FX_W-1]}}, vf_kref_q}
  );
  wire signed [ERR_W-1:0] edge_wide = $signed(
      {{(ERR_W - EDGE_FX_W) {vf_edge_q[EDGE_FX_W-1]}}, vf_edge_q}
  );
  wire signed [ERR_W-1:0] other_wide = $signed(
      {{(ERR_W - EDGE_FX_W) {vf_width_edge_q[EDGE_FX_W-1]}}, vf_width_edge_q}
  );
  wire signed [ERR_W-1:0] vf_err_now = vf_xk_q - edge_wide;

  // d to the nearest 1/256 tap, a half up
  wire signed [ERR_W-1:0] disp_full = vf_sum_up_q >>> 1;
  wire signed [EDGE_FX_W-1:0] disp_held = (disp_full > MOVE_TOP) ? MOVE_TOP[EDGE_FX_W-1:0] :
      ((disp_full < MOVE_BOTTOM) ? MOVE_BOTTOM[EDGE_FX_W-1:0] : disp_full[EDGE_FX_W-1:0]);
  wire settled = !vf_sat_e_q && !vf_sat_l_q && (vf_sum_q > -SUM_ONE) && (vf_sum_q < SUM_ONE);

  // SEQUENCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vf_state_q <= VS_IDLE;
      vf_round_q <= {ROUND_W{1'b0}};
      vf_centre_q <= 1'b0;
      vf_late_q <= 1'b0;
      vf_code_q <= {STROBE_W{1'b0}};
      vf_deskew_q <= {DQ_BITS{DESKEW_HOME}};
      vf_use_q <= {DQ_BITS{1'b0}};
      vf_pass_cnt_q <= {(DQ_BITS * PASS_CNT_W) {1'b0}};
      vf_fail_q <= {DQ_BITS{1'b0}};
      vf_bad_q <= 1'b0;
      vf_edge_q <= {EDGE_FX_W{1'b0}};
      vf_kref_q <= {EDGE_FX_W{1'b0}};
      vf_width_edge_q <= {EDGE_FX_W{1'b0}};
      vf_reading_q <= {READ_W{1'b0}};
      vf_sat_q <= 1'b0;
      vf_xk_q <= {ERR_W{1'b0}};
      vf_err_e_q <= {ERR_W{1'b0}};
      vf_err_l_q <= {ERR_W{1'b0}};
      vf_sat_e_q <= 1'b0;
      vf_sat_l_q <= 1'b0;
      vf_sum_q <= {ERR_W{1'b0}};
      vf_sum_up_q <= {ERR_W{1'b0}};
      vf_spread_q <= {ERR_W{1'b0}};
      vf_width_q <= {ERR_W{1'b0}};
      vf_eye_q <= {ERR_W{1'b0}};
      vf_settled_q <= 1'b0;
      vf_disp_q <= {EDGE_FX_W{1'b0}};
      vf_shift_q <= 1'b0;
      vf_move_q <= {EDGE_FX_W{1'b0}};
      vf_wait_q <= {WAIT_W{1'b0}};
      vf_pass_q <= 1'b0;
      vf_done_q <= 1'b0;
    end else begin
      vf_done_q  <= 1'b0;
      vf_shift_q <= 1'b0;
      case (vf_state_q)
        VS_IDLE: begin
          if (vf_start) begin
            vf_round_q  <= {ROUND_W{1'b0}};
            vf_centre_q <= 1'b0;
            vf_late_q   <= 1'b0;
            vf_pass_q   <= 1'b0;
            vf_state_q  <= VS_ISSUE;
          end
        end

        // READ SETUP
        // A probe takes its code and ladder when it is issued, the centre read the live codes.
        VS_ISSUE: begin
          if (vf_centre_q) begin
            vf_code_q   <= vf_strobe;
            vf_deskew_q <= vf_deskew;
          end else begin
            vf_code_q   <= vf_late_q ? vf_probe_late : vf_probe_early;
            vf_deskew_q <= lad_probe_deskew;
            vf_use_q    <= lad_use;
          end
          vf_state_q <= VS_READ;
        end
        VS_READ: begin
          if (vf_rd_done) begin
            vf_pass_cnt_q <= tr_res_pass;
            vf_fail_q <= tr_res_fail;
            vf_bad_q <= tr_res_bad;
            vf_edge_q <= $signed(vf_late_q ? vf_late_fx : vf_early_fx);
            vf_width_edge_q <= $signed(vf_late_q ? vf_early_fx : vf_late_fx);
            vf_kref_q <= $signed(vf_late_q ? vf_kref_l : vf_kref_e);
            vf_state_q <= vf_centre_q ? VS_CENTRE : VS_READING;
          end
        end

        // ERROR OF ONE PROBE
        VS_READING: begin
          vf_reading_q <= $signed(rd_reading);
          vf_sat_q <= rd_saturated;
          vf_state_q <= vf_bad_q ? VS_END : VS_REF;
        end
        VS_REF: begin
          vf_xk_q <= reading_fx - kref_wide;
          vf_state_q <= VS_ERROR;
        end
        VS_ERROR: begin
          if (vf_late_q) begin
            vf_err_l_q <= vf_err_now;
            vf_sat_l_q <= vf_sat_q;
            vf_width_q <= edge_wide - other_wide;
            vf_state_q <= VS_SUM;
          end else begin
            vf_err_e_q <= vf_err_now;
            vf_sat_e_q <= vf_sat_q;
            vf_late_q  <= 1'b1;
            vf_state_q <= VS_ISSUE;
          end
        end

        // DISPLACEMENT AND EYE OF THE ROUND
        VS_SUM: begin
          vf_sum_q <= vf_err_e_q + vf_err_l_q;
          vf_sum_up_q <= vf_err_e_q + vf_err_l_q + SUM_ROUND;
          vf_spread_q <= vf_err_l_q - vf_err_e_q;
          vf_state_q <= VS_JUDGE;
        end
        VS_JUDGE: begin
          vf_eye_q <= vf_width_q + vf_spread_q;
          vf_settled_q <= settled;
          vf_disp_q <= disp_held;
          vf_state_q <= VS_MOVE;
        end

        // SHIFT LOAD
        // vf_move changes only with a request, so it holds while the load is pending.
        VS_MOVE: begin
          if (vf_disp_q != {EDGE_FX_W{1'b0}}) begin
            vf_shift_q <= 1'b1;
            vf_move_q  <= vf_disp_q;
            vf_wait_q  <= MOVE_WAIT;
            vf_state_q <= VS_WAIT;
          end else begin
            vf_state_q <= VS_NEXT;
          end
        end
        VS_WAIT: begin
          if (vf_wait_q != {WAIT_W{1'b0}}) begin
            vf_wait_q <= vf_wait_q - 1'b1;
          end else begin
            vf_state_q <= VS_NEXT;
          end
        end
        VS_NEXT: begin
          vf_late_q <= 1'b0;
          if (vf_settled_q) begin
            vf_centre_q <= 1'b1;
            vf_state_q  <= ($signed(vf_eye_q) < EYE_MIN) ? VS_END : VS_ISSUE;
          end else if (vf_round_q == ROUND_LAST) begin
            vf_state_q <= VS_END;
          end else begin
            vf_round_q <= vf_round_q + 1'b1;
            vf_state_q <= VS_ISSUE;
          end
        end

        // CENTRE READ
        VS_CENTRE: begin
          vf_pass_q  <= !vf_bad_q && (vf_fail_q == {DQ_BITS{1'b0}});
          vf_state_q <= VS_END;
        end
        VS_END: begin
          vf_done_q  <= 1'b1;
          vf_state_q <= VS_IDLE;
        end
        default: vf_state_q <= VS_IDLE;
      endcase
    end
  end

  assign vf_rd_req = (vf_state_q == VS_READ);
  assign vf_rd_strobe = vf_code_q;
  assign vf_rd_deskew = vf_deskew_q;
  assign vf_shift = vf_shift_q;
  assign vf_move = vf_move_q;
  assign vf_done = vf_done_q;
  assign vf_pass = vf_pass_q;

endmodule
