// Training sweeps of one CS: taps per CK, strobe edges per DQ, deskew and its confirming sweep.
module els_train_sweep (
    clk,
    rst_n,
    sw_start,
    sw_step1,
    sw_ck_done,
    sw_rd_req,
    sw_rd_strobe,
    sw_rd_deskew,
    sw_rd_shift,
    sw_rd_done,
    tr_res_fail,
    tr_res_timeout,
    sw_done,
    sw_ok,
    sw_reason,
    sw_strobe,
    sw_deskew,
    sw_early,
    sw_late,
    sw_com_early,
    sw_com_late,
    sw_taps_ck
);

  `include "els_defs.vh"

  localparam integer STATE_W = 5;
  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_CK = 5'd1;  // step 1 runs in els_train_ck
  localparam [4:0] ST_READ = 5'd2;
  localparam [4:0] ST_EYE_COARSE = 5'd3;
  localparam [4:0] ST_EYE_CHECK = 5'd4;
  localparam [4:0] ST_EYE_REDUCE = 5'd5;
  localparam [4:0] ST_RANGES = 5'd6;
  localparam [4:0] ST_EDGE_START = 5'd7;
  localparam [4:0] ST_EDGE_FINE = 5'd8;
  localparam [4:0] ST_COMMON = 5'd9;
  localparam [4:0] ST_CENTRES = 5'd10;
  localparam [4:0] ST_DESKEW = 5'd11;
  localparam [4:0] ST_SIDE_CODE = 5'd12;
  localparam [4:0] ST_SIDE = 5'd13;
  localparam [4:0] ST_CORRECT = 5'd14;
  localparam [4:0] ST_END = 5'd15;

  localparam integer CODE_W = STROBE_W;
  localparam integer BUS_W = DQ_BITS * CODE_W;
  localparam integer SUM_W = CODE_W + 1;
  localparam integer DIFF_W = CODE_W + 2;  // signed deskew before the range check
  localparam [CODE_W-1:0] CODE_TOP = {CODE_W{1'b1}};

  // CONFIRMING SWEEP
  localparam integer SIDE_W = 3;  // offset index on one side
  localparam integer SIDE_EDGE_W = SIDE_W + 1;
  localparam integer SIDE_BUS_W = DQ_BITS * SIDE_EDGE_W;
  localparam [SIDE_W-1:0] SIDE_LAST = 3'd6;  // seven offsets per side
  localparam [CODE_W-1:0] SIDE_BACK = 8'd2;  // first offset, inside half the narrowest window
  localparam integer REP_W = 2;
  localparam [REP_W-1:0] REP_LAST = 2'd2;  // three reads per offset
  localparam integer MOVE_W = SIDE_EDGE_W + 1;  // signed centre offset in quarter taps

  input wire clk;
  input wire rst_n;
  input wire sw_start;
  output wire sw_step1;  // reads run at clk/2
  output wire sw_ck_done;

  // PATTERN READS
  output wire sw_rd_req;  // held from the read until its result
  output wire [STROBE_W-1:0] sw_rd_strobe;
  output wire [DESKEW_BUS_W-1:0] sw_rd_deskew;
  output wire [CMP_SHIFT_W-1:0] sw_rd_shift;
  input wire sw_rd_done;
  input wire [DQ_BITS-1:0] tr_res_fail;
  input wire tr_res_timeout;

  // RESULTS
  output wire sw_done;
  output wire sw_ok;
  output wire [REASON_W-1:0] sw_reason;
  output wire [STROBE_W-1:0] sw_strobe;
  output wire [DESKEW_BUS_W-1:0] sw_deskew;
  output wire [EYE_W-1:0] sw_early;
  output wire [EYE_W-1:0] sw_late;
  output wire [EYE_W-1:0] sw_com_early;
  output wire [EYE_W-1:0] sw_com_late;
  output wire [TAPS_CK_W-1:0] sw_taps_ck;

  integer i;
  integer j;
  integer m;
  integer n;

  reg [STATE_W-1:0] sw_state_q;
  reg [STATE_W-1:0] sw_eval_q;  // state that takes the next read result
  reg [REASON_W-1:0] sw_reason_q;
  reg sw_done_q;

  reg [CODE_W-1:0] sw_code_q;
  reg [DQ_BITS-1:0] sw_pass_q;

  // STEP 3 STATE, ONE ENTRY PER DQ
  reg [CODE_W-1:0] sw_step_q;
  reg [CODE_W-1:0] sw_step_less_q;  // coarse step minus one
  reg [DQ_BITS-1:0] sw_found_q;
  reg [DQ_BITS-1:0] sw_held_q;  // passed at two coarse codes in a row
  reg [DQ_BITS-1:0] sw_closed_q;
  reg sw_high_q;
  reg sw_late_side_q;  // a step-1 search or the confirming sweep runs on the late side
  reg [CODE_W-1:0] sw_dq_first_q[0:DQ_BITS-1];
  reg [CODE_W-1:0] sw_dq_last_q[0:DQ_BITS-1];
  reg [2:0] sw_index_q;
  reg [CODE_W-1:0] sw_min_first_q;
  reg [CODE_W-1:0] sw_max_first_q;
  reg [CODE_W-1:0] sw_min_last_q;
  reg [CODE_W-1:0] sw_max_last_q;
  reg [CODE_W-1:0] sw_end_q;
  reg [CODE_W-1:0] sw_early_from_q;
  reg [CODE_W-1:0] sw_early_to_q;
  reg [CODE_W-1:0] sw_late_from_q;
  reg [CODE_W-1:0] sw_late_to_q;

  // STEP 4 STATE
  reg [CODE_W-1:0] sw_com_early_q;
  reg [CODE_W-1:0] sw_com_late_q;
  reg [CODE_W-1:0] sw_min_width_q;  // narrowest per-DQ window
  reg [CODE_W-1:0] sw_centre_q;
  reg [SUM_W-1:0] sw_base_q;
  reg [CODE_W-1:0] sw_dq_centre_q[0:DQ_BITS-1];
  reg [DESKEW_W-1:0] sw_dq_deskew_q[0:DQ_BITS-1];
  reg [CODE_W-1:0] sw_side_from_q;  // distance of the first offset from the strobe
  reg [SIDE_W-1:0] sw_side_index_q;
  reg [REP_W-1:0] sw_rep_q;
  reg [CODE_W-1:0] sw_early_q;
  reg [CODE_W-1:0] sw_late_q;

  // READ RESULT
  wire any_pass = |sw_pass_q;

  // STEP 1, TAPS PER CK
  wire ck_start = sw_start && (sw_state_q == ST_IDLE);
  wire ck_step1;
  wire ck_rd_req;
  wire [CODE_W-1:0] ck_code;
  wire [DESKEW_W-1:0] ck_deskew;
  wire [CMP_SHIFT_W-1:0] ck_shift;
  wire ck_end;
  wire ck_fail;
  wire [REASON_W-1:0] ck_reason;
  wire [CODE_W-1:0] ck_tpb;

  els_train_ck u_ck (
      .clk           (clk),
      .rst_n         (rst_n),
      .ck_start      (ck_start),
      .ck_step1      (ck_step1),
      .ck_done       (sw_ck_done),
      .ck_rd_req     (ck_rd_req),
      .ck_code       (ck_code),
      .ck_deskew     (ck_deskew),
      .ck_shift      (ck_shift),
      .ck_rd_done    (sw_rd_done),
      .ck_pass       (sw_pass_q[0]),
      .tr_res_timeout(tr_res_timeout),
      .ck_end        (ck_end),
      .ck_fail       (ck_fail),
      .ck_reason     (ck_reason),
      .ck_tpb        (ck_tpb)
  );

  // COARSE STEPS
  wire [SUM_W-1:0] up_eye = {1'b0, sw_code_q} + {1'b0, sw_step_q};
  wire [CODE_W-1:0] next_up_eye = up_eye[CODE_W] ? CODE_TOP : up_eye[CODE_W-1:0];
  wire at_top = (sw_code_q == CODE_TOP);

  // PER-DQ UPDATES OF THE EYE SWEEP
  // A DQ passes at random near the late edge of the previous beat's window and near the early
  // edge of the next one. Such a pass covers one coarse code at most, so a window counts only
  // from its second coarse pass, and a lone pass is forgotten at the next failing read.
  reg [DQ_BITS-1:0] closed_next;
  reg [DQ_BITS-1:0] found_next;
  reg [DQ_BITS-1:0] held_next;
  reg [DQ_BITS-1:0] first_zero;  // the window starts at code 0
  reg [BUS_W-1:0] first_bus;
  reg [BUS_W-1:0] last_bus;
  always @(*) begin
    for (i = 0; i < DQ_BITS; i = i + 1) begin
      first_zero[i] = (sw_dq_first_q[i] == {CODE_W{1'b0}});
      held_next[i] = sw_held_q[i] || (sw_found_q[i] && sw_pass_q[i]);
      found_next[i] = sw_pass_q[i] || (sw_found_q[i] && sw_held_q[i]);
      closed_next[i] = sw_closed_q[i] || (sw_held_q[i] && !sw_pass_q[i]);
      first_bus[i*CODE_W+:CODE_W] = sw_dq_first_q[i];
      last_bus[i*CODE_W+:CODE_W] = sw_dq_last_q[i];
    end
  end

  // STEP-1 EDGE SEARCHES
  wire [BUS_W-1:0] early_bus;
  wire [BUS_W-1:0] late_bus;
  wire early_all;
  wire late_all;
  wire edge_init = (sw_state_q == ST_EYE_CHECK);
  wire edge_fine = (sw_state_q == ST_EDGE_FINE);

  els_train_edge #(
      .LATE(0)
  ) u_early (
      .clk        (clk),
      .rst_n      (rst_n),
      .eg_init    (edge_init),
      .eg_coarse  (first_bus),
      .eg_reach   (sw_step_less_q),
      .eg_take    (edge_fine && !sw_late_side_q),
      .eg_code    (sw_code_q),
      .eg_pass    (sw_pass_q),
      .eg_edge    (early_bus),
      .eg_all_done(early_all)
  );

  els_train_edge #(
      .LATE(1)
  ) u_late (
      .clk        (clk),
      .rst_n      (rst_n),
      .eg_init    (edge_init),
      .eg_coarse  (last_bus),
      .eg_reach   (sw_step_less_q),
      .eg_take    (edge_fine && sw_late_side_q),
      .eg_code    (sw_code_q),
      .eg_pass    (sw_pass_q),
      .eg_edge    (late_bus),
      .eg_all_done(late_all)
  );

  wire side_all = sw_late_side_q ? late_all : early_all;
  wire [CODE_W-1:0] side_from = sw_late_side_q ? sw_late_from_q : sw_early_from_q;
  wire [CODE_W-1:0] side_to = sw_late_side_q ? sw_late_to_q : sw_early_to_q;
  wire [CODE_W-1:0] index_early = early_bus[sw_index_q*CODE_W+:CODE_W];
  wire [CODE_W-1:0] index_late = late_bus[sw_index_q*CODE_W+:CODE_W];

  // FINE RANGES
  wire [CODE_W-1:0] early_from = sw_min_first_q - sw_step_less_q;
  wire [CODE_W-1:0] early_to = sw_max_first_q - 1'b1;
  wire [SUM_W-1:0] late_reach = {1'b0, sw_max_last_q} + {1'b0, sw_step_less_q};
  wire [CODE_W-1:0] late_to = (late_reach >= {1'b0, CODE_TOP}) ? (CODE_TOP - 1'b1) :
      late_reach[CODE_W-1:0];
  wire [CODE_W-1:0] half_eye = (sw_com_late_q - sw_com_early_q) >> 1;
  wire [CODE_W-1:0] common_centre = sw_com_early_q + half_eye;
  wire [CODE_W-1:0] dq_width = index_late - index_early;

  // EDGE ESTIMATES
  wire [CODE_W-1:0] half_width = sw_min_width_q >> 1;
  wire [SUM_W-1:0] late_reach_edge = {1'b0, sw_centre_q} + {1'b0, half_width};
  wire [CODE_W-1:0] edge_early = (half_width > sw_centre_q) ? {CODE_W{1'b0}} :
      (sw_centre_q - half_width);
  wire [CODE_W-1:0] edge_late = late_reach_edge[CODE_W] ? CODE_TOP : late_reach_edge[CODE_W-1:0];

  // DESKEW
  reg signed [DIFF_W-1:0] deskew_calc[0:DQ_BITS-1];
  reg [DQ_BITS-1:0] deskew_bad;
  always @(*) begin
    for (j = 0; j < DQ_BITS; j = j + 1) begin
      deskew_calc[j] = $signed({1'b0, sw_base_q}) - $signed({2'b00, sw_dq_centre_q[j]});
      deskew_bad[j]  = (deskew_calc[j] < 0) || (deskew_calc[j] > 31);
    end
  end

  // CONFIRMING SWEEP, ONE SEARCH PER SIDE
  // The strobe moves out from S with the new deskew codes held. A common deskew offset would shift
  // the samples alike, but it would clamp the codes of strongly skewed DQs at 0 or 31.
  wire confirm_first = (sw_rep_q == {REP_W{1'b0}});
  wire confirm_last = (sw_rep_q == REP_LAST);
  wire confirm_take = (sw_state_q == ST_SIDE);
  wire confirm_init = (sw_state_q == ST_DESKEW);
  wire [SIDE_BUS_W-1:0] confirm_early_bus;
  wire [SIDE_BUS_W-1:0] confirm_late_bus;
  wire confirm_early_all;
  wire confirm_late_all;

  els_train_side #(
      .INDEX_W(SIDE_W)
  ) u_side_early (
      .clk        (clk),
      .rst_n      (rst_n),
      .sd_init    (confirm_init),
      .sd_take    (confirm_take && !sw_late_side_q),
      .sd_first   (confirm_first),
      .sd_last    (confirm_last),
      .sd_index   (sw_side_index_q),
      .sd_pass    (sw_pass_q),
      .sd_edge    (confirm_early_bus),
      .sd_all_done(confirm_early_all)
  );

  els_train_side #(
      .INDEX_W(SIDE_W)
  ) u_side_late (
      .clk        (clk),
      .rst_n      (rst_n),
      .sd_init    (confirm_init),
      .sd_take    (confirm_take && sw_late_side_q),
      .sd_first   (confirm_first),
      .sd_last    (confirm_last),
      .sd_index   (sw_side_index_q),
      .sd_pass    (sw_pass_q),
      .sd_edge    (confirm_late_bus),
      .sd_all_done(confirm_late_all)
  );

  wire confirm_all = sw_late_side_q ? confirm_late_all : confirm_early_all;
  wire [SUM_W-1:0] confirm_distance = {1'b0, sw_side_from_q} +
      {{(SUM_W - SIDE_W) {1'b0}}, sw_side_index_q};
  wire confirm_low = (confirm_distance > {1'b0, sw_centre_q});
  wire [CODE_W-1:0] confirm_down = sw_centre_q - confirm_distance[CODE_W-1:0];
  wire [SUM_W:0] confirm_up = {2'b00, sw_centre_q} + {1'b0, confirm_distance};
  wire confirm_high = (confirm_up > {2'b00, CODE_TOP});
  wire confirm_out = sw_late_side_q ? confirm_high : confirm_low;
  wire [CODE_W-1:0] confirm_code = sw_late_side_q ? confirm_up[CODE_W-1:0] : confirm_down;

  // The early edge lies at h + r and the late one at h - r for a DQ sampling r taps late, so
  // their difference in half taps is four times r. It is rounded to the nearest tap, a half up.
  reg signed [MOVE_W-1:0] move_quarters;
  reg signed [MOVE_W-1:0] move_round;
  reg signed [DIFF_W-1:0] corrected[0:DQ_BITS-1];
  reg [DQ_BITS-1:0] corrected_bad;
  always @(*) begin
    for (j = 0; j < DQ_BITS; j = j + 1) begin
      move_quarters = $signed({1'b0, confirm_early_bus[j*SIDE_EDGE_W+:SIDE_EDGE_W]}) -
          $signed({1'b0, confirm_late_bus[j*SIDE_EDGE_W+:SIDE_EDGE_W]});
      move_round = (move_quarters + $signed({{(MOVE_W - 2) {1'b0}}, 2'd2})) >>> 2;
      corrected[j] = $signed({{(DIFF_W - DESKEW_W) {1'b0}}, sw_dq_deskew_q[j]}) +
          $signed({{(DIFF_W - MOVE_W) {move_round[MOVE_W-1]}}, move_round});
      corrected_bad[j] = (corrected[j] < 0) || (corrected[j] > 31);
    end
  end

  // CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sw_state_q <= ST_IDLE;
      sw_eval_q <= ST_IDLE;
      sw_reason_q <= TR_OK;
      sw_done_q <= 1'b0;
      sw_code_q <= {CODE_W{1'b0}};
      sw_pass_q <= {DQ_BITS{1'b0}};
      sw_step_q <= {CODE_W{1'b0}};
      sw_step_less_q <= {CODE_W{1'b0}};
      sw_found_q <= {DQ_BITS{1'b0}};
      sw_held_q <= {DQ_BITS{1'b0}};
      sw_closed_q <= {DQ_BITS{1'b0}};
      sw_high_q <= 1'b0;
      sw_late_side_q <= 1'b0;
      sw_index_q <= 3'd0;
      sw_min_first_q <= {CODE_W{1'b0}};
      sw_max_first_q <= {CODE_W{1'b0}};
      sw_min_last_q <= {CODE_W{1'b0}};
      sw_max_last_q <= {CODE_W{1'b0}};
      sw_end_q <= {CODE_W{1'b0}};
      sw_early_from_q <= {CODE_W{1'b0}};
      sw_early_to_q <= {CODE_W{1'b0}};
      sw_late_from_q <= {CODE_W{1'b0}};
      sw_late_to_q <= {CODE_W{1'b0}};
      sw_com_early_q <= {CODE_W{1'b0}};
      sw_com_late_q <= {CODE_W{1'b0}};
      sw_min_width_q <= {CODE_W{1'b0}};
      sw_centre_q <= {CODE_W{1'b0}};
      sw_base_q <= {SUM_W{1'b0}};
      sw_side_from_q <= {CODE_W{1'b0}};
      sw_side_index_q <= {SIDE_W{1'b0}};
      sw_rep_q <= {REP_W{1'b0}};
      sw_early_q <= {CODE_W{1'b0}};
      sw_late_q <= {CODE_W{1'b0}};
      for (m = 0; m < DQ_BITS; m = m + 1) begin
        sw_dq_first_q[m]  <= {CODE_W{1'b0}};
        sw_dq_last_q[m]   <= {CODE_W{1'b0}};
        sw_dq_centre_q[m] <= {CODE_W{1'b0}};
        sw_dq_deskew_q[m] <= DESKEW_HOME;
      end
    end else begin
      sw_done_q <= 1'b0;
      if (sw_rd_req && sw_rd_done) begin
        sw_pass_q <= ~tr_res_fail;
      end

      case (sw_state_q)
        ST_IDLE: begin
          if (sw_start) begin
            sw_code_q  <= {CODE_W{1'b0}};
            sw_rep_q   <= {REP_W{1'b0}};
            sw_eval_q  <= ST_EYE_COARSE;
            sw_state_q <= ST_CK;
          end
        end

        // READ AND RESULT
        ST_READ: begin
          if (sw_rd_done) begin
            if (tr_res_timeout) begin
              sw_reason_q <= TR_TIMEOUT;
              sw_state_q  <= ST_END;
            end else begin
              sw_state_q <= sw_eval_q;
            end
          end
        end

        // STEP 3, COARSE SWEEP AT THE OWN RATIO
        ST_CK: begin
          if (ck_fail) begin
            sw_reason_q <= ck_reason;
            sw_done_q   <= 1'b1;
            sw_state_q  <= ST_IDLE;
          end else if (ck_end) begin
            sw_step_q <= (ck_tpb < 8'd8) ? 8'd1 : (ck_tpb >> 3);
            sw_step_less_q <= (ck_tpb < 8'd8) ? 8'd0 : ((ck_tpb >> 3) - 1'b1);
            sw_found_q <= {DQ_BITS{1'b0}};
            sw_held_q <= {DQ_BITS{1'b0}};
            sw_closed_q <= {DQ_BITS{1'b0}};
            sw_high_q <= 1'b0;
            sw_state_q <= (ck_tpb == {CODE_W{1'b0}}) ? ST_END : ST_READ;
            if (ck_tpb == {CODE_W{1'b0}}) begin
              sw_reason_q <= TR_NO_CK;
            end
          end
        end
        ST_EYE_COARSE: begin
          for (m = 0; m < DQ_BITS; m = m + 1) begin
            if (sw_pass_q[m] && !sw_closed_q[m]) begin
              sw_dq_last_q[m] <= sw_code_q;
              if (!sw_found_q[m]) begin
                sw_dq_first_q[m] <= sw_code_q;
              end
            end
          end
          sw_found_q  <= found_next;
          sw_held_q   <= held_next;
          sw_closed_q <= closed_next;
          if (at_top || (&closed_next)) begin
            sw_high_q  <= at_top && any_pass;
            sw_state_q <= ST_EYE_CHECK;
          end else begin
            sw_code_q  <= next_up_eye;
            sw_state_q <= ST_READ;
          end
        end
        ST_EYE_CHECK: begin
          sw_index_q <= 3'd0;
          sw_min_first_q <= CODE_TOP;
          sw_max_first_q <= {CODE_W{1'b0}};
          sw_min_last_q <= CODE_TOP;
          sw_max_last_q <= {CODE_W{1'b0}};
          if (sw_found_q == {DQ_BITS{1'b0}}) begin
            sw_reason_q <= TR_NO_WINDOW;
            sw_state_q  <= ST_END;
          end else if (|(sw_held_q & first_zero)) begin
            sw_reason_q <= TR_TRUNC_LOW;
            sw_state_q  <= ST_END;
          end else if (sw_high_q) begin
            sw_reason_q <= TR_TRUNC_HIGH;
            sw_state_q  <= ST_END;
          end else if (!(&sw_found_q)) begin
            sw_reason_q <= TR_NO_WINDOW;
            sw_state_q  <= ST_END;
          end else begin
            sw_state_q <= ST_EYE_REDUCE;
          end
        end

        // One DQ per cycle keeps the reductions to a compare per stage
        ST_EYE_REDUCE: begin
          if (sw_dq_first_q[sw_index_q] < sw_min_first_q) begin
            sw_min_first_q <= sw_dq_first_q[sw_index_q];
          end
          if (sw_dq_first_q[sw_index_q] > sw_max_first_q) begin
            sw_max_first_q <= sw_dq_first_q[sw_index_q];
          end
          if (sw_dq_last_q[sw_index_q] < sw_min_last_q) begin
            sw_min_last_q <= sw_dq_last_q[sw_index_q];
          end
          if (sw_dq_last_q[sw_index_q] > sw_max_last_q) begin
            sw_max_last_q <= sw_dq_last_q[sw_index_q];
          end
          sw_index_q <= sw_index_q + 1'b1;
          if (sw_index_q == 3'd7) begin
            sw_state_q <= ST_RANGES;
          end
        end
        ST_RANGES: begin
          sw_early_from_q <= early_from;
          sw_early_to_q <= early_to;
          sw_late_from_q <= sw_min_last_q + 1'b1;
          sw_late_to_q <= late_to;
          sw_late_side_q <= 1'b0;
          sw_state_q <= ST_EDGE_START;
        end

        // STEP 3, STEP-1 SEARCHES BELOW EACH FIRST AND ABOVE EACH LAST COARSE PASS
        ST_EDGE_START: begin
          sw_code_q <= side_from;
          sw_end_q <= side_to;
          sw_eval_q <= ST_EDGE_FINE;
          sw_index_q <= 3'd0;
          sw_com_early_q <= {CODE_W{1'b0}};
          sw_com_late_q <= CODE_TOP;
          sw_min_width_q <= CODE_TOP;
          if (side_from <= side_to) begin
            sw_state_q <= ST_READ;
          end else if (sw_late_side_q) begin
            sw_state_q <= ST_COMMON;
          end else begin
            sw_late_side_q <= 1'b1;
          end
        end
        ST_EDGE_FINE: begin
          if ((sw_code_q == sw_end_q) || side_all) begin
            sw_late_side_q <= 1'b1;
            sw_state_q <= sw_late_side_q ? ST_COMMON : ST_EDGE_START;
          end else begin
            sw_code_q  <= sw_code_q + 1'b1;
            sw_state_q <= ST_READ;
          end
        end

        // STEP 3, COMMON WINDOW
        ST_COMMON: begin
          if (index_early > sw_com_early_q) begin
            sw_com_early_q <= index_early;
          end
          if (index_late < sw_com_late_q) begin
            sw_com_late_q <= index_late;
          end
          if (dq_width < sw_min_width_q) begin
            sw_min_width_q <= dq_width;
          end
          sw_index_q <= sw_index_q + 1'b1;
          if (sw_index_q == 3'd7) begin
            sw_state_q <= ST_CENTRES;
          end
        end

        // STEP 4, CENTRES AND DESKEW
        // The edges were taken at deskew 16, so the common centre is already the strobe that
        // leaves every deskew code 16 above its deskew-0 value.
        ST_CENTRES: begin
          sw_centre_q <= common_centre;
          sw_base_q   <= {1'b0, common_centre} + {{(SUM_W - DESKEW_W) {1'b0}}, DESKEW_HOME};
          for (m = 0; m < DQ_BITS; m = m + 1) begin
            sw_dq_centre_q[m] <= early_bus[m*CODE_W+:CODE_W] +
                ((late_bus[m*CODE_W+:CODE_W] - early_bus[m*CODE_W+:CODE_W]) >> 1);
          end
          if (sw_com_early_q > sw_com_late_q) begin
            sw_reason_q <= TR_NO_WINDOW;
            sw_state_q  <= ST_END;
          end else begin
            sw_state_q <= ST_DESKEW;
          end
        end
        ST_DESKEW: begin
          for (m = 0; m < DQ_BITS; m = m + 1) begin
            sw_dq_deskew_q[m] <= deskew_calc[m][DESKEW_W-1:0];
          end
          sw_side_from_q <= (half_width > SIDE_BACK) ? (half_width - SIDE_BACK) : {CODE_W{1'b0}};
          sw_side_index_q <= {SIDE_W{1'b0}};
          sw_late_side_q <= 1'b0;
          sw_eval_q <= ST_SIDE;
          if (|deskew_bad) begin
            sw_reason_q <= TR_DESKEW_RANGE;
            sw_state_q  <= ST_END;
          end else begin
            sw_state_q <= ST_SIDE_CODE;
          end
        end

        // STEP 4, CONFIRMING SWEEP OF BOTH SIDES
        ST_SIDE_CODE: begin
          sw_code_q <= confirm_code;
          if (confirm_out) begin
            sw_reason_q <= TR_DESKEW_RANGE;
            sw_state_q  <= ST_END;
          end else begin
            sw_state_q <= ST_READ;
          end
        end
        ST_SIDE: begin
          sw_rep_q <= confirm_last ? {REP_W{1'b0}} : (sw_rep_q + 1'b1);
          if (!confirm_last) begin
            sw_state_q <= ST_READ;
          end else if (confirm_all) begin
            sw_side_index_q <= {SIDE_W{1'b0}};
            sw_late_side_q <= 1'b1;
            sw_state_q <= sw_late_side_q ? ST_CORRECT : ST_SIDE_CODE;
          end else if (sw_side_index_q == SIDE_LAST) begin
            sw_reason_q <= TR_DESKEW_RANGE;
            sw_state_q  <= ST_END;
          end else begin
            sw_side_index_q <= sw_side_index_q + 1'b1;
            sw_state_q <= ST_SIDE_CODE;
          end
        end
        ST_CORRECT: begin
          for (m = 0; m < DQ_BITS; m = m + 1) begin
            sw_dq_deskew_q[m] <= corrected[m][DESKEW_W-1:0];
          end
          // Every DQ is centred on the strobe after deskew, so the narrowest DQ window bounds
          // the eye that step 5 measures, not the common window taken at deskew 16.
          sw_early_q  <= edge_early;
          sw_late_q   <= edge_late;
          sw_reason_q <= (|corrected_bad) ? TR_DESKEW_RANGE : TR_OK;
          sw_state_q  <= ST_END;
        end

        ST_END: begin
          sw_done_q  <= 1'b1;
          sw_state_q <= ST_IDLE;
        end
        default: sw_state_q <= ST_IDLE;
      endcase
    end
  end

  // READ CODES
  reg [DESKEW_BUS_W-1:0] deskew_bus;
  always @(*) begin
    for (n = 0; n < DQ_BITS; n = n + 1) begin
      deskew_bus[n*DESKEW_W+:DESKEW_W] = sw_dq_deskew_q[n];
    end
  end

  wire confirm = (sw_eval_q == ST_SIDE);

  // Each side holds its code at zero while the other one sweeps, so an OR selects it.
  assign sw_rd_req = (sw_state_q == ST_READ) || ck_rd_req;
  assign sw_rd_strobe = sw_code_q | ck_code;
  assign sw_rd_deskew = confirm ? deskew_bus : {DQ_BITS{ck_deskew}};
  assign sw_rd_shift = ck_shift;
  assign sw_step1 = ck_step1;

  // RESULTS
  assign sw_done = sw_done_q;
  // A step-1 failure shows its reason during its last cycle, as the register takes it one later.
  assign sw_ok = (sw_reason == TR_OK);
  assign sw_reason = ck_fail ? ck_reason : sw_reason_q;
  assign sw_strobe = sw_centre_q;
  assign sw_deskew = deskew_bus;
  assign sw_early = sw_early_q;
  assign sw_late = sw_late_q;
  assign sw_com_early = sw_com_early_q;
  assign sw_com_late = sw_com_late_q;
  assign sw_taps_ck = {ck_tpb, 1'b0};

endmodule
