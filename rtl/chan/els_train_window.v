// Common window of the trained codes from per-DQ pass counts, with the centre fraction, width and edge references.
module els_train_window (
    clk,
    rst_n,
    tw_start,
    sw_early,
    sw_late,
    tw_op_valid,
    tr_op_ready,
    tw_op_strobe,
    tr_res_valid,
    tr_res_pass,
    tr_res_timeout,
    tw_done,
    tw_fail,
    tw_reason,
    tw_strobe,
    tw_frac,
    tw_width,
    tw_kref_e,
    tw_kref_l,
    tw_early,
    tw_late
);

  `include "els_defs.vh"

  localparam integer STATE_W = 5;
  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_ZONE = 5'd1;
  localparam [4:0] ST_READ = 5'd2;
  localparam [4:0] ST_REDUCE = 5'd3;
  localparam [4:0] ST_BASE = 5'd4;
  localparam [4:0] ST_EDGE = 5'd5;
  localparam [4:0] ST_POSITION = 5'd6;
  localparam [4:0] ST_RUNGS = 5'd7;
  localparam [4:0] ST_LADDER = 5'd8;
  localparam [4:0] ST_READING = 5'd9;
  localparam [4:0] ST_MEAN = 5'd10;
  localparam [4:0] ST_REFERENCE = 5'd11;
  localparam [4:0] ST_SIDE = 5'd12;
  localparam [4:0] ST_CENTRE = 5'd13;
  localparam [4:0] ST_ROUND = 5'd14;
  localparam [4:0] ST_END = 5'd15;

  localparam integer CODE_W = STROBE_W;
  localparam integer ZONE_CODES = 8;
  localparam integer LADDER_POS = ZONE_CODES + 1;  // ladder codes Q0 to Q0 + 8
  localparam integer COUNT_W = PASS_CNT_W;
  localparam integer DQ_SUM_W = 8;  // 2 reads x 8 codes x 8 bytes
  localparam integer RUNG_SUM_W = 8;  // 8 rungs x 2 reads x 8 bytes
  localparam integer PAIR_W = RUNG_SUM_W + 1;
  localparam integer FX_W = EDGE_FX_W;
  localparam integer POS_W = CODE_W + 2;  // signed ladder offset from the zone start
  localparam [CODE_W-1:0] EARLY_BACK = 8'd4;
  localparam [CODE_W-1:0] LATE_BACK = 8'd3;
  localparam [CODE_W-1:0] LATE_TOP = 8'd251;  // highest late estimate whose zone fits
  localparam [COUNT_W-1:0] COUNT_ALL = PAT_PROBE_LEN[COUNT_W-1:0];
  localparam signed [FX_W-1:0] KREF_TOP = 18'sd2047;
  localparam signed [FX_W-1:0] KREF_BOTTOM = -18'sd2048;
  localparam signed [FX_W-1:0] HALF_TAP = 18'sd128;
  localparam signed [FX_W-1:0] LADDER_BIAS = 18'sd1024;  // four taps

  input wire clk;
  input wire rst_n;
  input wire tw_start;

  // CODES OF THE SWEEPS
  input wire [EYE_W-1:0] sw_early;  // S - floor(w/2) of the strobe step
  input wire [EYE_W-1:0] sw_late;

  // PATTERN READS
  output wire tw_op_valid;
  input wire tr_op_ready;
  output wire [STROBE_W-1:0] tw_op_strobe;
  input wire tr_res_valid;
  input wire [DQ_BITS*PASS_CNT_W-1:0] tr_res_pass;
  input wire tr_res_timeout;

  // RESULTS
  output wire tw_done;
  output wire tw_fail;
  output wire [REASON_W-1:0] tw_reason;
  output wire [STROBE_W-1:0] tw_strobe;
  output wire [FRAC_W-1:0] tw_frac;
  output wire [TRK_WIDTH_W-1:0] tw_width;
  output wire [KREF_W-1:0] tw_kref_e;
  output wire [KREF_W-1:0] tw_kref_l;
  output wire [EYE_W-1:0] tw_early;
  output wire [EYE_W-1:0] tw_late;

  integer i;
  integer j;
  integer k;
  integer d;
  integer p;
  integer m;
  integer n;

  reg [STATE_W-1:0] tw_state_q;
  reg [REASON_W-1:0] tw_reason_q;
  reg tw_done_q;
  reg tw_late_side_q;
  reg tw_outside_q;  // an early edge lies outside its zone
  reg tw_issued_q;  // the slot took the read, its result is owed
  reg [CODE_W-1:0] tw_zone_q;  // first code of the zone
  reg [2:0] tw_index_q;  // code within the zone
  reg tw_rep_q;  // second read of the code
  reg [2:0] tw_dq_q;

  // COUNTS OF ONE SIDE
  reg [DQ_SUM_W-1:0] tw_sum_q[0:DQ_BITS-1];
  reg [RUNG_SUM_W-1:0] tw_rung_q[0:LADDER_POS-1];  // ladder at Q0 + j, rungs inside the zone
  reg [DQ_BITS-1:0] tw_low_all_q;  // every byte matched at the first code of the zone
  reg [DQ_BITS-1:0] tw_low_none_q;
  reg [DQ_BITS-1:0] tw_high_all_q;  // at the last code
  reg [DQ_BITS-1:0] tw_high_none_q;
  reg [DQ_SUM_W-1:0] tw_min_q;

  // ARITHMETIC OF ONE SIDE, IN 1/256 TAP
  reg signed [FX_W-1:0] tw_base_q;
  reg signed [FX_W-1:0] tw_edge_q;
  reg signed [POS_W-1:0] tw_offset_q;
  reg [3:0] tw_pos_q;
  reg [RUNG_SUM_W-1:0] tw_rung_a_q;
  reg [RUNG_SUM_W-1:0] tw_rung_b_q;
  reg [PAIR_W-1:0] tw_pair_q;
  reg signed [FX_W-1:0] tw_xbase_q;
  reg signed [FX_W-1:0] tw_reading_q;
  reg signed [FX_W-1:0] tw_kref_q;  // mean reading minus the edge

  // RESULTS
  reg [FX_W-1:0] tw_early_fx_q;  // signed
  reg [FX_W-1:0] tw_late_fx_q;
  reg [KREF_W-1:0] tw_kref_e_q;
  reg [KREF_W-1:0] tw_kref_l_q;
  reg [TRK_WIDTH_W-1:0] tw_centre_q;
  reg [STROBE_W-1:0] tw_strobe_q;
  reg [FRAC_W-1:0] tw_frac_q;
  reg [TRK_WIDTH_W-1:0] tw_width_q;
  reg [EYE_W-1:0] tw_early_q;
  reg [EYE_W-1:0] tw_late_q;

  // READ RESULT
  wire read_done = tr_res_valid && tw_issued_q;
  wire last_read = (tw_index_q == 3'd7) && tw_rep_q;

  reg [COUNT_W-1:0] count[0:DQ_BITS-1];
  reg [DQ_BITS-1:0] count_all;
  reg [DQ_BITS-1:0] count_none;
  always @(*) begin
    for (i = 0; i < DQ_BITS; i = i + 1) begin
      count[i] = tr_res_pass[i*COUNT_W+:COUNT_W];
      count_all[i] = (count[i] == COUNT_ALL);
      count_none[i] = (count[i] == {COUNT_W{1'b0}});
    end
  end

  // LADDER RUNGS OF THIS READ
  // The read at zone code k is rung i of the ladder at Q0 + k + 4 - i, so ladder j takes DQ k + 4 - j.
  reg [COUNT_W-1:0] rung_count[0:LADDER_POS-1];
  always @(*) begin
    k = {29'd0, tw_index_q};
    for (j = 0; j < LADDER_POS; j = j + 1) begin
      rung_count[j] = {COUNT_W{1'b0}};
      for (d = 0; d < DQ_BITS; d = d + 1) begin
        if (k + RUNG_HALF == d + j) begin
          rung_count[j] = count[d];
        end
      end
    end
  end

  // ZONE
  wire early_low = (sw_early < EARLY_BACK);
  wire late_high = (sw_late > LATE_TOP);
  wire [CODE_W-1:0] zone_early = sw_early - EARLY_BACK;
  wire [CODE_W-1:0] zone_late = sw_late - LATE_BACK;

  // EDGE OUTSIDE ITS ZONE
  wire [DQ_BITS-1:0] outside = tw_late_side_q ? (tw_high_all_q | tw_low_none_q) :
      (tw_low_all_q | tw_high_none_q);

  // SATURATED RUNGS
  // A rung whose code lies past the zone on the side of the eye counts as passing both reads.
  // On the early side ladder j has j - 4 such rungs, on the late side 4 - j.
  function automatic [RUNG_SUM_W-1:0] rung_fill;
    input late;
    input [3:0] pos;
    begin
      if (!late && (pos > 4'd4)) begin
        rung_fill = {pos - 4'd4, 4'd0};
      end else if (late && (pos < 4'd4)) begin
        rung_fill = {4'd4 - pos, 4'd0};
      end else begin
        rung_fill = {RUNG_SUM_W{1'b0}};
      end
    end
  endfunction

  // SIDE ARITHMETIC OPERANDS
  wire [CODE_W+1:0] zone_plus = {2'b00, tw_zone_q} + 10'd7;
  wire [CODE_W+1:0] zone_minus = {2'b00, tw_zone_q} - 10'd1;
  wire signed [FX_W-1:0] min_fx = $signed({{(FX_W - DQ_SUM_W - 4) {1'b0}}, tw_min_q, 4'd0});
  wire signed [POS_W-1:0] edge_code = tw_edge_q[FX_W-1:8];
  wire [3:0] pos_next = tw_pos_q + 1'b1;

  // The positions stay within the nine ladders, and the select says so to synthesis as well
  reg [RUNG_SUM_W-1:0] rung_at_pos;
  reg [RUNG_SUM_W-1:0] rung_at_next;
  always @(*) begin
    rung_at_pos  = {RUNG_SUM_W{1'b0}};
    rung_at_next = {RUNG_SUM_W{1'b0}};
    for (p = 0; p < LADDER_POS; p = p + 1) begin
      if ({28'd0, tw_pos_q} == p) begin
        rung_at_pos = tw_rung_q[p];
      end
      if ({28'd0, pos_next} == p) begin
        rung_at_next = tw_rung_q[p];
      end
    end
  end
  wire [CODE_W+1:0] ladder_code = {2'b00, tw_zone_q} + {6'd0, tw_pos_q};
  wire signed [FX_W-1:0] ladder_fx = $signed({ladder_code, 8'd0});
  wire signed [FX_W-1:0] pair_fx = $signed({{(FX_W - PAIR_W - 3) {1'b0}}, tw_pair_q, 3'd0});

  // HELD REFERENCE
  wire [KREF_W-1:0] kref_held = (tw_kref_q > KREF_TOP) ? KREF_TOP[KREF_W-1:0] :
      (tw_kref_q < KREF_BOTTOM) ? KREF_BOTTOM[KREF_W-1:0] : tw_kref_q[KREF_W-1:0];

  // CENTRE AND ROUNDING
  // Both edges are multiples of 1/16 tap, so their halves add to the centre exactly. The
  // centre lies between -1/4 and 255 1/2 taps, so sixteen bits of it suffice here.
  wire [TRK_WIDTH_W-1:0] centre_fx = tw_early_fx_q[1+:TRK_WIDTH_W] + tw_late_fx_q[1+:TRK_WIDTH_W];
  wire [TRK_WIDTH_W-1:0] width_fx = tw_late_fx_q[0+:TRK_WIDTH_W] - tw_early_fx_q[0+:TRK_WIDTH_W];
  wire [TRK_WIDTH_W-1:0] rounded = tw_centre_q + 16'd128;
  wire signed [FX_W-1:0] early_round = $signed(tw_early_fx_q) + HALF_TAP;
  wire signed [FX_W-1:0] late_round = $signed(tw_late_fx_q) + HALF_TAP;
  wire window_empty = ($signed(tw_late_fx_q) <= $signed(tw_early_fx_q));

  function automatic [EYE_W-1:0] code_held;
    input signed [FX_W-1:0] value;
    begin
      if (value < 0) begin
        code_held = {EYE_W{1'b0}};
      end else if (value[FX_W-1:8] > 255) begin
        code_held = {EYE_W{1'b1}};
      end else begin
        code_held = value[8+:EYE_W];
      end
    end
  endfunction

  // CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tw_state_q <= ST_IDLE;
      tw_reason_q <= TR_OK;
      tw_done_q <= 1'b0;
      tw_late_side_q <= 1'b0;
      tw_outside_q <= 1'b0;
      tw_issued_q <= 1'b0;
      tw_zone_q <= {CODE_W{1'b0}};
      tw_index_q <= 3'd0;
      tw_rep_q <= 1'b0;
      tw_dq_q <= 3'd0;
      tw_low_all_q <= {DQ_BITS{1'b0}};
      tw_low_none_q <= {DQ_BITS{1'b0}};
      tw_high_all_q <= {DQ_BITS{1'b0}};
      tw_high_none_q <= {DQ_BITS{1'b0}};
      tw_min_q <= {DQ_SUM_W{1'b0}};
      tw_base_q <= {FX_W{1'b0}};
      tw_edge_q <= {FX_W{1'b0}};
      tw_offset_q <= {POS_W{1'b0}};
      tw_pos_q <= 4'd0;
      tw_rung_a_q <= {RUNG_SUM_W{1'b0}};
      tw_rung_b_q <= {RUNG_SUM_W{1'b0}};
      tw_pair_q <= {PAIR_W{1'b0}};
      tw_xbase_q <= {FX_W{1'b0}};
      tw_reading_q <= {FX_W{1'b0}};
      tw_kref_q <= {FX_W{1'b0}};
      tw_early_fx_q <= {FX_W{1'b0}};
      tw_late_fx_q <= {FX_W{1'b0}};
      tw_kref_e_q <= {KREF_W{1'b0}};
      tw_kref_l_q <= {KREF_W{1'b0}};
      tw_centre_q <= {TRK_WIDTH_W{1'b0}};
      tw_strobe_q <= {STROBE_W{1'b0}};
      tw_frac_q <= {FRAC_W{1'b0}};
      tw_width_q <= {TRK_WIDTH_W{1'b0}};
      tw_early_q <= {EYE_W{1'b0}};
      tw_late_q <= {EYE_W{1'b0}};
      for (m = 0; m < DQ_BITS; m = m + 1) begin
        tw_sum_q[m] <= {DQ_SUM_W{1'b0}};
      end
      for (n = 0; n < LADDER_POS; n = n + 1) begin
        tw_rung_q[n] <= {RUNG_SUM_W{1'b0}};
      end
    end else begin
      tw_done_q <= 1'b0;
      if (tw_op_valid && tr_op_ready) begin
        tw_issued_q <= 1'b1;
      end else if (tr_res_valid) begin
        tw_issued_q <= 1'b0;
      end

      case (tw_state_q)
        ST_IDLE: begin
          if (tw_start) begin
            tw_late_side_q <= 1'b0;
            tw_outside_q <= 1'b0;
            tw_reason_q <= TR_OK;
            tw_state_q <= ST_ZONE;
          end
        end

        // ZONE OF ONE SIDE
        ST_ZONE: begin
          tw_zone_q  <= tw_late_side_q ? zone_late : zone_early;
          tw_index_q <= 3'd0;
          tw_rep_q   <= 1'b0;
          for (m = 0; m < DQ_BITS; m = m + 1) begin
            tw_sum_q[m] <= {DQ_SUM_W{1'b0}};
          end
          for (n = 0; n < LADDER_POS; n = n + 1) begin
            tw_rung_q[n] <= {RUNG_SUM_W{1'b0}};
          end
          // Both zones are checked before the first read
          if (!tw_late_side_q && early_low) begin
            tw_reason_q <= TR_TRUNC_LOW;
            tw_state_q  <= ST_END;
          end else if (!tw_late_side_q && late_high) begin
            tw_reason_q <= TR_TRUNC_HIGH;
            tw_state_q  <= ST_END;
          end else begin
            tw_state_q <= ST_READ;
          end
        end

        // TWO READS PER CODE, COUNTS SUMMED AS THEY ARRIVE
        ST_READ: begin
          if (read_done) begin
            for (m = 0; m < DQ_BITS; m = m + 1) begin
              tw_sum_q[m] <= tw_sum_q[m] + {{(DQ_SUM_W - COUNT_W) {1'b0}}, count[m]};
            end
            for (n = 0; n < LADDER_POS; n = n + 1) begin
              tw_rung_q[n] <= tw_rung_q[n] + {{(RUNG_SUM_W - COUNT_W) {1'b0}}, rung_count[n]};
            end
            if (tw_index_q == 3'd0) begin
              tw_low_all_q  <= (tw_rep_q ? tw_low_all_q : {DQ_BITS{1'b1}}) & count_all;
              tw_low_none_q <= (tw_rep_q ? tw_low_none_q : {DQ_BITS{1'b1}}) & count_none;
            end
            if (tw_index_q == 3'd7) begin
              tw_high_all_q  <= (tw_rep_q ? tw_high_all_q : {DQ_BITS{1'b1}}) & count_all;
              tw_high_none_q <= (tw_rep_q ? tw_high_none_q : {DQ_BITS{1'b1}}) & count_none;
            end
            tw_rep_q <= !tw_rep_q;
            if (tw_rep_q) begin
              tw_index_q <= tw_index_q + 1'b1;
            end
            if (tr_res_timeout) begin
              tw_reason_q <= TR_TIMEOUT;
              tw_state_q  <= ST_END;
            end else if (last_read) begin
              tw_dq_q <= 3'd0;
              tw_min_q <= {DQ_SUM_W{1'b1}};
              tw_state_q <= ST_REDUCE;
            end
          end
        end

        // One DQ per cycle keeps the reduction to a compare per stage
        ST_REDUCE: begin
          if (tw_sum_q[tw_dq_q] < tw_min_q) begin
            tw_min_q <= tw_sum_q[tw_dq_q];
          end
          tw_dq_q <= tw_dq_q + 1'b1;
          // An edge outside its zone ends the measurement once both zones are read
          if (tw_dq_q == 3'd7) begin
            tw_outside_q <= tw_outside_q || (|outside);
            if (tw_late_side_q && (tw_outside_q || (|outside))) begin
              tw_reason_q <= TR_DESKEW_RANGE;
              tw_state_q  <= ST_END;
            end else begin
              tw_state_q <= ST_BASE;
            end
          end
        end

        // COMMON EDGE OF THE SIDE
        // The common early edge is the latest DQ edge and the common late edge the earliest, so
        // on both sides the DQ with the fewest matches. Early: 256*(Q0 + 7) + 128 - 16*T, late:
        // 256*(Q0 - 1) + 128 + 16*T.
        ST_BASE: begin
          tw_base_q  <= $signed({tw_late_side_q ? zone_minus : zone_plus, 8'd128});
          tw_state_q <= ST_EDGE;
        end
        ST_EDGE: begin
          tw_edge_q  <= tw_late_side_q ? (tw_base_q + min_fx) : (tw_base_q - min_fx);
          tw_state_q <= ST_POSITION;
        end

        // LADDER POSITIONS AROUND THE EDGE
        ST_POSITION: begin
          tw_offset_q <= edge_code - $signed({2'b00, tw_zone_q});
          tw_state_q  <= ST_RUNGS;
        end
        ST_RUNGS: begin
          if (tw_offset_q < 0) begin
            tw_pos_q <= 4'd0;
          end else if (tw_offset_q > 7) begin
            tw_pos_q <= 4'd7;
          end else begin
            tw_pos_q <= tw_offset_q[3:0];
          end
          tw_state_q <= ST_LADDER;
        end

        // MEAN OF FOUR LADDER READINGS, TWO POSITIONS BY TWO REPEATS
        // Early: 256*Qa + 1024 - 8*(U(Qa) + U(Qa + 1)), late: 256*Qa - 1024 + 8*(...).
        ST_LADDER: begin
          tw_rung_a_q <= rung_at_pos + rung_fill(tw_late_side_q, tw_pos_q);
          tw_rung_b_q <= rung_at_next + rung_fill(tw_late_side_q, pos_next);
          tw_xbase_q  <= tw_late_side_q ? (ladder_fx - LADDER_BIAS) : (ladder_fx + LADDER_BIAS);
          tw_state_q  <= ST_READING;
        end
        ST_READING: begin
          tw_pair_q  <= {1'b0, tw_rung_a_q} + {1'b0, tw_rung_b_q};
          tw_state_q <= ST_MEAN;
        end
        ST_MEAN: begin
          tw_reading_q <= tw_late_side_q ? (tw_xbase_q + pair_fx) : (tw_xbase_q - pair_fx);
          tw_state_q   <= ST_REFERENCE;
        end
        ST_REFERENCE: begin
          tw_kref_q  <= tw_reading_q - tw_edge_q;
          tw_state_q <= ST_SIDE;
        end
        ST_SIDE: begin
          if (tw_late_side_q) begin
            tw_late_fx_q <= tw_edge_q;
            tw_kref_l_q  <= kref_held;
            tw_state_q   <= ST_CENTRE;
          end else begin
            tw_early_fx_q <= tw_edge_q;
            tw_kref_e_q <= kref_held;
            tw_late_side_q <= 1'b1;
            tw_state_q <= ST_ZONE;
          end
        end

        // CENTRE, FRACTION AND WIDTH
        ST_CENTRE: begin
          tw_centre_q <= centre_fx;
          tw_width_q  <= width_fx;
          if (window_empty) begin
            tw_reason_q <= TR_NO_WINDOW;
            tw_state_q  <= ST_END;
          end else begin
            tw_state_q <= ST_ROUND;
          end
        end
        // S' = floor(C + 1/2), and the fraction C - S' is the low byte of C + 1/2 less a half
        ST_ROUND: begin
          tw_strobe_q <= rounded[8+:STROBE_W];
          tw_frac_q   <= {~rounded[7], ~rounded[7], rounded[6:0]};
          tw_early_q  <= code_held(early_round);
          tw_late_q   <= code_held(late_round);
          tw_state_q  <= ST_END;
        end

        ST_END: begin
          tw_done_q  <= 1'b1;
          tw_state_q <= ST_IDLE;
        end
        default: tw_state_q <= ST_IDLE;
      endcase
    end
  end

  // OUTPUTS
  assign tw_op_valid = (tw_state_q == ST_READ) && !tw_issued_q && !read_done;
  assign tw_op_strobe = tw_zone_q + {5'd0, tw_index_q};
  assign tw_done = tw_done_q;
  assign tw_fail = (tw_reason_q != TR_OK);
  assign tw_reason = tw_reason_q;
  assign tw_strobe = tw_strobe_q;
  assign tw_frac = tw_frac_q;
  assign tw_width = tw_width_q;
  assign tw_kref_e = tw_kref_e_q;
  assign tw_kref_l = tw_kref_l_q;
  assign tw_early = tw_early_q;
  assign tw_late = tw_late_q;

endmodule
