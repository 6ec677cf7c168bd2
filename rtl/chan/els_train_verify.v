// Short verify of one CS: centre and both inner edge points, then a shift search on a failing side.
module els_train_verify (
    clk,
    rst_n,
    vf_start,
    vf_strobe,
    vf_early,
    vf_late,
    vf_rd_req,
    vf_rd_strobe,
    vf_rd_done,
    tr_res_fail,
    tr_res_timeout,
    vf_done,
    vf_pass,
    vf_moved,
    vf_shift,
    vf_new_strobe,
    vf_new_early,
    vf_new_late
);

  `include "els_defs.vh"

  localparam integer STATE_W = 4;
  localparam [3:0] VS_IDLE = 4'd0;
  localparam [3:0] VS_READ = 4'd1;
  localparam [3:0] VS_CENTRE = 4'd2;
  localparam [3:0] VS_EARLY = 4'd3;
  localparam [3:0] VS_LATE = 4'd4;
  localparam [3:0] VS_SEARCH = 4'd5;
  localparam [3:0] VS_SEARCH_EVAL = 4'd6;
  localparam [3:0] VS_SHIFT = 4'd7;
  localparam [3:0] VS_CONFIRM = 4'd8;
  localparam [3:0] VS_MARGIN = 4'd9;
  localparam [3:0] VS_CHECK = 4'd10;
  localparam [3:0] VS_END = 4'd11;

  localparam integer CODE_W = STROBE_W;
  localparam integer WIDE_W = CODE_W + 2;  // signed room for codes moved past either end
  localparam integer DIST_W = 6;  // search offset from the edge estimate, 0 to 32
  localparam [DIST_W-1:0] SEARCH_SPAN = 6'd32;
  localparam signed [WIDE_W-1:0] INNER = 10'sd2;  // side points two taps inside the edges
  localparam signed [WIDE_W-1:0] MARGIN = 10'sd4;  // taps required between strobe and edge

  input wire clk;
  input wire rst_n;
  input wire vf_start;
  input wire [STROBE_W-1:0] vf_strobe;
  input wire [EYE_W-1:0] vf_early;
  input wire [EYE_W-1:0] vf_late;

  // PATTERN READS
  output wire vf_rd_req;  // held from the read until its result
  output wire [STROBE_W-1:0] vf_rd_strobe;
  input wire vf_rd_done;
  input wire [DQ_BITS-1:0] tr_res_fail;
  input wire tr_res_timeout;

  // RESULT
  output wire vf_done;
  output wire vf_pass;
  output wire vf_moved;  // edges and strobe shifted by vf_shift
  output wire [DRIFT_W-1:0] vf_shift;
  output wire [STROBE_W-1:0] vf_new_strobe;
  output wire [EYE_W-1:0] vf_new_early;
  output wire [EYE_W-1:0] vf_new_late;

  reg [STATE_W-1:0] vf_state_q;
  reg [STATE_W-1:0] vf_eval_q;
  reg [CODE_W-1:0] vf_code_q;
  reg vf_ok_q;  // the last read passed on every DQ
  reg [CODE_W-1:0] vf_strobe_q;
  reg [CODE_W-1:0] vf_early_q;
  reg [CODE_W-1:0] vf_late_q;
  reg vf_centre_ok_q;
  reg vf_early_ok_q;
  reg vf_late_side_q;  // the search runs inward from the late edge
  reg [DIST_W-1:0] vf_lo_q;
  reg [DIST_W-1:0] vf_hi_q;
  reg signed [WIDE_W-1:0] vf_below_q;  // strobe minus early edge
  reg signed [WIDE_W-1:0] vf_above_q;  // late edge minus strobe
  reg signed [DRIFT_W-1:0] vf_shift_q;
  reg vf_moved_q;
  reg vf_pass_q;
  reg vf_done_q;

  // CODES
  wire signed [WIDE_W-1:0] early_wide = $signed({2'b00, vf_early_q});
  wire signed [WIDE_W-1:0] late_wide = $signed({2'b00, vf_late_q});
  wire signed [WIDE_W-1:0] early_in = early_wide + INNER;
  wire signed [WIDE_W-1:0] late_in = late_wide - INNER;
  wire [DIST_W-1:0] probe_dist = (vf_lo_q + vf_hi_q) >> 1;
  wire signed [WIDE_W-1:0] dist_wide = $signed({{(WIDE_W - DIST_W) {1'b0}}, probe_dist});
  wire signed [WIDE_W-1:0] search_code = vf_late_side_q ? (late_wide - dist_wide) :
      (early_wide + dist_wide);
  wire signed [DRIFT_W-1:0] hi_drift = $signed({{(DRIFT_W - DIST_W) {1'b0}}, vf_hi_q});
  wire signed [DRIFT_W-1:0] shift_found = vf_late_side_q ? -hi_drift : hi_drift;
  wire signed [WIDE_W-1:0] shift_wide = $signed(
      {{(WIDE_W - DRIFT_W) {vf_shift_q[DRIFT_W-1]}}, vf_shift_q}
  );
  wire signed [WIDE_W-1:0] strobe_wide = $signed({2'b00, vf_strobe_q});

  function automatic [CODE_W-1:0] clamp;
    input signed [WIDE_W-1:0] value;
    begin
      if (value < 0) begin
        clamp = {CODE_W{1'b0}};
      end else if (value > 255) begin
        clamp = {CODE_W{1'b1}};
      end else begin
        clamp = value[CODE_W-1:0];
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vf_state_q <= VS_IDLE;
      vf_eval_q <= VS_IDLE;
      vf_code_q <= {CODE_W{1'b0}};
      vf_ok_q <= 1'b0;
      vf_strobe_q <= {CODE_W{1'b0}};
      vf_early_q <= {CODE_W{1'b0}};
      vf_late_q <= {CODE_W{1'b0}};
      vf_centre_ok_q <= 1'b0;
      vf_early_ok_q <= 1'b0;
      vf_late_side_q <= 1'b0;
      vf_lo_q <= {DIST_W{1'b0}};
      vf_hi_q <= {DIST_W{1'b0}};
      vf_below_q <= {WIDE_W{1'b0}};
      vf_above_q <= {WIDE_W{1'b0}};
      vf_shift_q <= {DRIFT_W{1'b0}};
      vf_moved_q <= 1'b0;
      vf_pass_q <= 1'b0;
      vf_done_q <= 1'b0;
    end else begin
      vf_done_q <= 1'b0;
      case (vf_state_q)
        VS_IDLE: begin
          if (vf_start) begin
            vf_strobe_q <= vf_strobe;
            vf_early_q  <= vf_early;
            vf_late_q   <= vf_late;
            vf_moved_q  <= 1'b0;
            vf_shift_q  <= {DRIFT_W{1'b0}};
            vf_code_q   <= vf_strobe;
            vf_eval_q   <= VS_CENTRE;
            vf_state_q  <= VS_READ;
          end
        end
        VS_READ: begin
          if (vf_rd_done) begin
            vf_ok_q <= !(|tr_res_fail) && !tr_res_timeout;
            vf_state_q <= vf_eval_q;
          end
        end

        // CENTRE, THEN BOTH SIDES
        VS_CENTRE: begin
          vf_centre_ok_q <= vf_ok_q;
          vf_code_q <= clamp(early_in);
          vf_eval_q <= VS_EARLY;
          vf_state_q <= vf_ok_q ? VS_READ : VS_CHECK;
        end
        VS_EARLY: begin
          vf_early_ok_q <= vf_ok_q;
          vf_code_q <= clamp(late_in);
          vf_eval_q <= VS_LATE;
          vf_state_q <= VS_READ;
        end
        VS_LATE: begin
          vf_lo_q <= {DIST_W{1'b0}};
          vf_hi_q <= SEARCH_SPAN;
          vf_late_side_q <= !vf_ok_q;
          if (!vf_ok_q && !vf_early_ok_q) begin
            vf_centre_ok_q <= 1'b0;
            vf_state_q <= VS_CHECK;
          end else if (vf_ok_q && vf_early_ok_q) begin
            vf_state_q <= VS_MARGIN;
          end else begin
            vf_moved_q <= 1'b1;
            vf_state_q <= VS_SEARCH;
          end
        end

        // FIRST PASSING CODE INSIDE THE FAILING EDGE
        // The distance found is taken as the displacement of the whole window.
        VS_SEARCH: begin
          if ((vf_hi_q - vf_lo_q) <= 6'd1) begin
            vf_shift_q <= shift_found;
            vf_state_q <= VS_SHIFT;
          end else begin
            vf_code_q  <= clamp(search_code);
            vf_eval_q  <= VS_SEARCH_EVAL;
            vf_state_q <= VS_READ;
          end
        end
        VS_SEARCH_EVAL: begin
          if (vf_ok_q) begin
            vf_hi_q <= probe_dist;
          end else begin
            vf_lo_q <= probe_dist;
          end
          vf_state_q <= VS_SEARCH;
        end

        // SHIFTED WINDOW AND ITS CENTRE READ
        VS_SHIFT: begin
          vf_strobe_q <= clamp(strobe_wide + shift_wide);
          vf_early_q  <= clamp(early_wide + shift_wide);
          vf_late_q   <= clamp(late_wide + shift_wide);
          vf_code_q   <= clamp(strobe_wide + shift_wide);
          vf_eval_q   <= VS_CONFIRM;
          vf_state_q  <= VS_READ;
        end
        VS_CONFIRM: begin
          vf_centre_ok_q <= vf_ok_q;
          vf_state_q <= VS_MARGIN;
        end

        // MARGINS OF THE STROBE TO BOTH EDGES
        VS_MARGIN: begin
          vf_below_q <= strobe_wide - early_wide;
          vf_above_q <= late_wide - strobe_wide;
          vf_state_q <= VS_CHECK;
        end
        VS_CHECK: begin
          vf_pass_q  <= vf_centre_ok_q && (vf_below_q >= MARGIN) && (vf_above_q >= MARGIN);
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
  assign vf_done = vf_done_q;
  assign vf_pass = vf_pass_q;
  assign vf_moved = vf_moved_q;
  assign vf_shift = vf_shift_q;
  assign vf_new_strobe = vf_strobe_q;
  assign vf_new_early = vf_early_q;
  assign vf_new_late = vf_late_q;

endmodule
