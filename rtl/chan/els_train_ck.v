// Taps per CK of one CS, measured at clk/2 on DQ0 from the edges of two neighbouring beats.
module els_train_ck (
    clk,
    rst_n,
    ck_start,
    ck_step1,
    ck_done,
    ck_rd_req,
    ck_code,
    ck_deskew,
    ck_shift,
    ck_rd_done,
    ck_pass,
    tr_res_timeout,
    ck_end,
    ck_fail,
    ck_reason,
    ck_tpb
);

  `include "els_defs.vh"

  localparam integer STATE_W = 4;
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_READ = 4'd1;
  localparam [3:0] ST_BIS = 4'd2;
  localparam [3:0] ST_BIS_EVAL = 4'd3;
  localparam [3:0] ST_COARSE = 4'd4;  // intended beat, coarse steps upwards
  localparam [3:0] ST_LATE = 4'd5;
  localparam [3:0] ST_NEXT = 4'd6;  // next beat upwards
  localparam [3:0] ST_NEXT_EDGE = 4'd7;
  localparam [3:0] ST_FALLBACK = 4'd8;
  localparam [3:0] ST_EARLY = 4'd9;
  localparam [3:0] ST_PREV = 4'd10;  // previous beat downwards
  localparam [3:0] ST_PREV_EDGE = 4'd11;
  localparam [3:0] ST_END = 4'd12;
  localparam [3:0] ST_FAIL = 4'd13;

  localparam integer CODE_W = STROBE_W;
  localparam integer SUM_W = CODE_W + 1;
  localparam [CODE_W-1:0] CODE_TOP = {CODE_W{1'b1}};
  localparam [CODE_W-1:0] CK_COARSE = 8'd8;  // intended beat
  localparam [CODE_W-1:0] CK_STEP = 8'd4;  // neighbouring beats
  localparam [CODE_W-1:0] CK_GRID = CK_STEP - 1'b1;
  // The next beat is read with every deskew code at 0 and the previous one with every code at 31,
  // so a code samples 16 taps later or 15 taps earlier than at deskew 16.
  localparam [DESKEW_W-1:0] CK_NEXT_DESKEW = 5'd0;
  localparam [DESKEW_W-1:0] CK_PREV_DESKEW = 5'd31;
  localparam [CODE_W-1:0] CK_NEXT_LEAD = {3'b000, DESKEW_HOME - CK_NEXT_DESKEW};
  localparam [CODE_W-1:0] CK_PREV_LAG = {3'b000, CK_PREV_DESKEW - DESKEW_HOME};

  input wire clk;
  input wire rst_n;
  input wire ck_start;
  output wire ck_step1;  // reads run at clk/2
  output wire ck_done;  // taps per CK are final

  // PATTERN READS
  output wire ck_rd_req;  // held from the read until its result
  output wire [CODE_W-1:0] ck_code;
  output wire [DESKEW_W-1:0] ck_deskew;  // every DQ
  output wire [CMP_SHIFT_W-1:0] ck_shift;
  input wire ck_rd_done;
  input wire ck_pass;  // DQ0 passed the last read
  input wire tr_res_timeout;

  // RESULT
  output wire ck_end;
  output wire ck_fail;
  output wire [REASON_W-1:0] ck_reason;
  output wire [CODE_W-1:0] ck_tpb;  // taps per beat at clk/2

  reg [STATE_W-1:0] ck_state_q;
  reg [STATE_W-1:0] ck_eval_q;  // state that takes the next read result
  reg [STATE_W-1:0] ck_ret_q;  // state after a bisection
  reg [REASON_W-1:0] ck_reason_q;
  reg ck_step1_q;
  reg ck_done_q;
  reg [CODE_W-1:0] ck_code_q;
  reg [DESKEW_W-1:0] ck_deskew_q;
  reg [CMP_SHIFT_W-1:0] ck_shift_q;

  reg ck_seen_q;
  reg [CODE_W-1:0] ck_first_pass_q;
  reg [CODE_W-1:0] ck_before_first_q;  // coarse code read just before the first pass
  reg [CODE_W-1:0] ck_last_pass_q;
  reg [CODE_W-1:0] ck_lo_q;
  reg [CODE_W-1:0] ck_hi_q;
  reg ck_find_first_q;  // bisection for the first passing code, else the last
  reg ck_miss_q;  // the last coarse read of a neighbouring beat failed
  reg [CODE_W-1:0] ck_edge_q;
  reg [CODE_W-1:0] ck_tpb_q;

  // COARSE STEPS
  wire [SUM_W-1:0] up_coarse = {1'b0, ck_code_q} + {1'b0, CK_COARSE};
  wire [CODE_W-1:0] next_up_coarse = up_coarse[CODE_W] ? CODE_TOP : up_coarse[CODE_W-1:0];
  wire [SUM_W-1:0] up_ck = {1'b0, ck_code_q} + {1'b0, CK_STEP};
  wire at_top = (ck_code_q == CODE_TOP);
  wire [SUM_W-1:0] edge_up = {1'b0, ck_edge_q} + {1'b0, CK_STEP};

  // NEIGHBOURING BEATS
  // Their sweeps run on codes that end at 255 and at 0, so the last two reads of either sweep are
  // a full step apart and a two-tap gap in a window cannot end it.
  wire [CODE_W-1:0] next_base = (ck_edge_q < CK_NEXT_LEAD - CK_STEP) ? {CODE_W{1'b0}} :
      (ck_edge_q - (CK_NEXT_LEAD - CK_STEP));
  wire [CODE_W-1:0] next_start = next_base | CK_GRID;
  wire [SUM_W-1:0] prev_base = {1'b0, ck_edge_q} + {1'b0, CK_PREV_LAG - CK_STEP};
  wire [CODE_W-1:0] prev_start = (prev_base[CODE_W] ? CODE_TOP : prev_base[CODE_W-1:0]) & ~CK_GRID;
  wire next_last = up_ck[CODE_W];
  wire prev_last = (ck_code_q < CK_STEP);

  // BISECTION
  wire [CODE_W-1:0] bis_gap = ck_hi_q - ck_lo_q;
  wire [CODE_W-1:0] bis_mid = ck_lo_q + (bis_gap >> 1);
  wire bis_end = (bis_gap <= 8'd1);

  // CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ck_state_q <= ST_IDLE;
      ck_eval_q <= ST_IDLE;
      ck_ret_q <= ST_IDLE;
      ck_reason_q <= TR_OK;
      ck_step1_q <= 1'b0;
      ck_done_q <= 1'b0;
      ck_code_q <= {CODE_W{1'b0}};
      ck_deskew_q <= DESKEW_HOME;
      ck_shift_q <= CMP_SHIFT_NONE;
      ck_seen_q <= 1'b0;
      ck_first_pass_q <= {CODE_W{1'b0}};
      ck_before_first_q <= {CODE_W{1'b0}};
      ck_last_pass_q <= {CODE_W{1'b0}};
      ck_lo_q <= {CODE_W{1'b0}};
      ck_hi_q <= {CODE_W{1'b0}};
      ck_find_first_q <= 1'b0;
      ck_miss_q <= 1'b0;
      ck_edge_q <= {CODE_W{1'b0}};
      ck_tpb_q <= {CODE_W{1'b0}};
    end else begin
      ck_done_q <= 1'b0;

      case (ck_state_q)
        ST_IDLE: begin
          if (ck_start) begin
            ck_step1_q  <= 1'b1;
            ck_code_q   <= {CODE_W{1'b0}};
            ck_deskew_q <= DESKEW_HOME;
            ck_shift_q  <= CMP_SHIFT_NONE;
            ck_seen_q   <= 1'b0;
            ck_eval_q   <= ST_COARSE;
            ck_state_q  <= ST_READ;
          end
        end

        // READ AND RESULT
        ST_READ: begin
          if (ck_rd_done) begin
            if (tr_res_timeout) begin
              ck_reason_q <= TR_TIMEOUT;
              ck_state_q  <= ST_FAIL;
            end else begin
              ck_state_q <= ck_eval_q;
            end
          end
        end

        // BISECTION ON ANY PASSING DQ
        ST_BIS: begin
          if (bis_end) begin
            ck_edge_q  <= ck_find_first_q ? ck_hi_q : ck_lo_q;
            ck_state_q <= ck_ret_q;
          end else begin
            ck_code_q  <= bis_mid;
            ck_eval_q  <= ST_BIS_EVAL;
            ck_state_q <= ST_READ;
          end
        end
        ST_BIS_EVAL: begin
          if (ck_pass != ck_find_first_q) begin
            ck_lo_q <= ck_code_q;
          end else begin
            ck_hi_q <= ck_code_q;
          end
          ck_state_q <= ST_BIS;
        end

        // LATE EDGE OF THE INTENDED BEAT
        ST_COARSE: begin
          if (ck_pass) begin
            ck_seen_q <= 1'b1;
            ck_last_pass_q <= ck_code_q;
            if (!ck_seen_q) begin
              ck_first_pass_q <= ck_code_q;
            end
          end
          if (!ck_pass && ck_seen_q) begin
            ck_lo_q <= ck_last_pass_q;
            ck_hi_q <= ck_code_q;
            ck_find_first_q <= 1'b0;
            ck_ret_q <= ST_LATE;
            ck_state_q <= ST_BIS;
          end else begin
            if (!ck_pass) begin
              ck_before_first_q <= ck_code_q;
            end
            if (at_top) begin
              ck_state_q <= ST_FALLBACK;
            end else begin
              ck_code_q  <= next_up_coarse;
              ck_state_q <= ST_READ;
            end
          end
        end
        ST_LATE: begin
          ck_tpb_q <= ck_edge_q;
          ck_seen_q <= 1'b0;
          ck_miss_q <= 1'b0;
          ck_shift_q <= CMP_SHIFT_NEXT;
          ck_deskew_q <= CK_NEXT_DESKEW;
          ck_code_q <= next_start;
          ck_eval_q <= ST_NEXT;
          ck_state_q <= ST_READ;
        end

        // LATE EDGE OF THE NEXT BEAT
        // The neighbouring beats keep the finer step. Just below the window of the beat after the
        // next one, DQ0 in its noisy zone can still take the next beat, and a step of 8 can land
        // there past the two failing reads that end this window.
        // Near the late edge of the previous beat's window DQ0 can sample the intended beat,
        // far below the intended window. The next beat then fails right above that pass, so a
        // failing first read sends the sweep back to shift 0 above the false window.
        // DQ0 can also miss for two taps at the early edge of the next beat's window. That window
        // therefore ends only at two failing reads in a row, and ck_hi_q keeps the first of them.
        ST_NEXT: begin
          ck_miss_q <= !ck_pass;
          if (ck_pass) begin
            ck_seen_q <= 1'b1;
            ck_last_pass_q <= ck_code_q;
          end else if (!ck_miss_q) begin
            ck_hi_q <= ck_code_q;
          end
          if (!ck_pass && !ck_seen_q) begin
            ck_shift_q  <= CMP_SHIFT_NONE;
            ck_deskew_q <= DESKEW_HOME;
            ck_code_q   <= edge_up[CODE_W-1:0];
            ck_eval_q   <= ST_COARSE;
            ck_state_q  <= edge_up[CODE_W] ? ST_FALLBACK : ST_READ;
          end else if (!ck_pass && ck_miss_q) begin
            ck_lo_q <= ck_last_pass_q;
            ck_find_first_q <= 1'b0;
            ck_ret_q <= ST_NEXT_EDGE;
            ck_state_q <= ST_BIS;
          end else if (next_last) begin
            ck_state_q <= ST_FALLBACK;
          end else begin
            ck_code_q  <= up_ck[CODE_W-1:0];
            ck_state_q <= ST_READ;
          end
        end
        ST_NEXT_EDGE: begin
          ck_tpb_q   <= ck_edge_q + CK_NEXT_LEAD - ck_tpb_q;
          ck_state_q <= ST_END;
        end

        // EARLY EDGES WHEN THE NEXT BEAT LIES PAST THE TOP CODE
        ST_FALLBACK: begin
          ck_shift_q  <= CMP_SHIFT_NONE;
          ck_deskew_q <= DESKEW_HOME;
          if ((!ck_seen_q && (ck_shift_q == CMP_SHIFT_NONE)) ||
              (ck_first_pass_q == {CODE_W{1'b0}})) begin
            ck_reason_q <= TR_NO_CK;
            ck_state_q  <= ST_FAIL;
          end else begin
            ck_lo_q <= ck_before_first_q;
            ck_hi_q <= ck_first_pass_q;
            ck_find_first_q <= 1'b1;
            ck_ret_q <= ST_EARLY;
            ck_state_q <= ST_BIS;
          end
        end
        ST_EARLY: begin
          ck_tpb_q <= ck_edge_q;
          ck_seen_q <= 1'b0;
          ck_miss_q <= 1'b0;
          ck_shift_q <= CMP_SHIFT_PREV;
          ck_deskew_q <= CK_PREV_DESKEW;
          ck_code_q <= prev_start;
          ck_eval_q <= ST_PREV;
          ck_state_q <= ST_READ;
        end
        // As for the next beat, the window ends at two failing reads in a row, and ck_lo_q
        // keeps the first of them.
        ST_PREV: begin
          ck_miss_q <= !ck_pass;
          if (ck_pass) begin
            ck_seen_q <= 1'b1;
            ck_last_pass_q <= ck_code_q;
          end else if (!ck_miss_q) begin
            ck_lo_q <= ck_code_q;
          end
          if (!ck_pass && ck_seen_q && ck_miss_q) begin
            ck_hi_q <= ck_last_pass_q;
            ck_find_first_q <= 1'b1;
            ck_ret_q <= ST_PREV_EDGE;
            ck_state_q <= ST_BIS;
          end else if ((!ck_pass && ck_miss_q) || prev_last) begin
            ck_reason_q <= TR_NO_CK;
            ck_state_q  <= ST_FAIL;
          end else begin
            ck_code_q  <= ck_code_q - CK_STEP;
            ck_state_q <= ST_READ;
          end
        end
        ST_PREV_EDGE: begin
          ck_tpb_q   <= ck_tpb_q + CK_PREV_LAG - ck_edge_q;
          ck_state_q <= ST_END;
        end

        // Return the code to zero on the way out, as the strobe sweep ORs it into its own.
        ST_END: begin
          ck_step1_q  <= 1'b0;
          ck_done_q   <= 1'b1;
          ck_shift_q  <= CMP_SHIFT_NONE;
          ck_deskew_q <= DESKEW_HOME;
          ck_code_q   <= {CODE_W{1'b0}};
          ck_state_q  <= ST_IDLE;
        end
        ST_FAIL: begin
          ck_step1_q  <= 1'b0;
          ck_deskew_q <= DESKEW_HOME;
          ck_state_q  <= ST_IDLE;
        end
        default: ck_state_q <= ST_IDLE;
      endcase
    end
  end

  // OUTPUTS
  assign ck_step1 = ck_step1_q;
  assign ck_done = ck_done_q;
  assign ck_rd_req = (ck_state_q == ST_READ);
  assign ck_code = ck_code_q;
  assign ck_deskew = ck_deskew_q;
  assign ck_shift = ck_shift_q;
  assign ck_end = (ck_state_q == ST_END);
  assign ck_fail = (ck_state_q == ST_FAIL);
  assign ck_reason = ck_reason_q;
  assign ck_tpb = ck_tpb_q;

endmodule
