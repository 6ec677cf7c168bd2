// System port R channel: merges both read buffers and the local error path per transaction.
module els_sys_rmerge (
    clk,
    rst_n,
    push_valid,
    push_path,
    push_id,
    push_resp,
    push_len,
    push_size,
    push_lane,
    push_one_word,
    rb_valid,
    rb_data,
    rb_err,
    sp_rb_pop,
    s_rid,
    s_rdata,
    s_rresp,
    s_rlast,
    s_rvalid,
    s_rready
);

  `include "els_defs.vh"

  localparam integer PATH_W = 2;
  localparam [1:0] PATH_CH0 = 2'd0;
  localparam [1:0] PATH_CH1 = 2'd1;
  localparam [1:0] PATH_ERR = 2'd2;
  localparam integer NUM_PATH = 3;
  localparam integer FIFO_DEPTH = 8;  // one entry per outstanding read
  localparam integer FIFO_AW = 3;

  // Transaction entry: id, local resp, beats-1, size, start lane, one-word wrap
  localparam integer RD_W = SYS_ID_W + AXI_RESP_W + AXI_LEN_W + 2 + 3 + 1;
  // R beat: id, data, resp, last
  localparam integer RB_W = SYS_ID_W + AXI_DATA_W + AXI_RESP_W + 1;

  input wire clk;
  input wire rst_n;

  // TRANSACTIONS IN AR ORDER
  input wire push_valid;
  input wire [PATH_W-1:0] push_path;
  input wire [SYS_ID_W-1:0] push_id;
  input wire [AXI_RESP_W-1:0] push_resp;  // response of a locally answered read
  input wire [AXI_LEN_W-1:0] push_len;
  input wire [1:0] push_size;
  input wire [2:0] push_lane;  // byte lane of the start address
  input wire push_one_word;  // wrap container of 8 bytes or less

  // READ BUFFERS
  input wire [NUM_CH-1:0] rb_valid;
  input wire [NUM_CH*AXI_DATA_W-1:0] rb_data;
  input wire [NUM_CH-1:0] rb_err;
  output wire [NUM_CH-1:0] sp_rb_pop;

  // AXI R
  output wire [SYS_ID_W-1:0] s_rid;
  output wire [AXI_DATA_W-1:0] s_rdata;
  output wire [AXI_RESP_W-1:0] s_rresp;
  output wire s_rlast;
  output wire s_rvalid;
  input wire s_rready;

  // TRANSACTION QUEUES, ONE PER PATH
  wire [NUM_PATH-1:0] sp_rdq_push;
  wire [NUM_PATH-1:0] sp_rdq_pop;
  wire [NUM_PATH-1:0] sp_rdq_empty;
  wire [RD_W-1:0] sp_rdq_head[0:NUM_PATH-1];

  genvar g;
  generate
    for (g = 0; g < NUM_PATH; g = g + 1) begin : g_rdq
      localparam [PATH_W-1:0] PATH = g;
      assign sp_rdq_push[g] = push_valid && (push_path == PATH);
      /* verilator lint_off PINCONNECTEMPTY */
      // Never full: at most eight reads are outstanding
      els_fifo #(
          .DEPTH (FIFO_DEPTH),
          .ADDR_W(FIFO_AW),
          .DATA_W(RD_W)
      ) u_rdq (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (sp_rdq_push[g]),
          .push_data({push_id, push_resp, push_len, push_size, push_lane, push_one_word}),
          .full     (),
          .pop      (sp_rdq_pop[g]),
          .pop_data (sp_rdq_head[g]),
          .empty    (sp_rdq_empty[g]),
          .count    ()
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  endgenerate

  // SOURCE PICK
  reg sp_r_act_q;
  reg [PATH_W-1:0] sp_r_path_q;
  reg [PATH_W-1:0] sp_r_last_q;  // path served last, for round robin
  reg [AXI_LEN_W-1:0] sp_r_cnt_q;
  reg [2:0] sp_r_lane_q;

  wire [NUM_PATH-1:0] sp_r_ready_src = {
    !sp_rdq_empty[2], !sp_rdq_empty[1] && rb_valid[1], !sp_rdq_empty[0] && rb_valid[0]
  };

  reg [PATH_W-1:0] sp_r_pick;
  always @* begin
    case (sp_r_last_q)
      PATH_CH0: sp_r_pick = sp_r_ready_src[1] ? PATH_CH1 : sp_r_ready_src[2] ? PATH_ERR : PATH_CH0;
      PATH_CH1: sp_r_pick = sp_r_ready_src[2] ? PATH_ERR : sp_r_ready_src[0] ? PATH_CH0 : PATH_CH1;
      default:  sp_r_pick = sp_r_ready_src[0] ? PATH_CH0 : sp_r_ready_src[1] ? PATH_CH1 : PATH_ERR;
    endcase
  end

  wire [PATH_W-1:0] sp_r_sel = sp_r_act_q ? sp_r_path_q : sp_r_pick;
  wire sp_r_sel_err = (sp_r_sel == PATH_ERR);
  wire [RD_W-1:0] sp_r_head = sp_r_sel_err ? sp_rdq_head[2] :
      sp_r_sel[0] ? sp_rdq_head[1] : sp_rdq_head[0];

  wire [SYS_ID_W-1:0] sp_r_id;
  wire [AXI_RESP_W-1:0] sp_r_err_resp;
  wire [AXI_LEN_W-1:0] sp_r_len;
  wire [1:0] sp_r_size;
  wire [2:0] sp_r_lane0;
  wire sp_r_one_word;
  assign {sp_r_id, sp_r_err_resp, sp_r_len, sp_r_size, sp_r_lane0, sp_r_one_word} = sp_r_head;

  // BEAT WALK
  wire sp_r_any = sp_r_act_q || (|sp_r_ready_src);
  wire sp_r_data_ok = sp_r_sel_err || rb_valid[sp_r_sel[0]];
  wire sp_r_out_ready;
  wire sp_r_emit = sp_r_any && sp_r_data_ok && sp_r_out_ready;

  wire [AXI_LEN_W-1:0] sp_r_cnt = sp_r_act_q ? sp_r_cnt_q : sp_r_len;
  wire [2:0] sp_r_lane = sp_r_act_q ? sp_r_lane_q : sp_r_lane0;
  reg [2:0] sp_r_size_mask;
  always @* begin
    case (sp_r_size)
      2'd0: sp_r_size_mask = 3'b000;
      2'd1: sp_r_size_mask = 3'b001;
      2'd2: sp_r_size_mask = 3'b011;
      default: sp_r_size_mask = 3'b111;
    endcase
  end

  wire sp_r_last = (sp_r_cnt == {AXI_LEN_W{1'b0}});
  wire [2:0] sp_r_lane_hi = sp_r_lane | sp_r_size_mask;
  wire [2:0] sp_r_lane_next = sp_r_lane_hi + 3'd1;
  // A one-word wrap revisits its word, which is released at the last beat whatever the lane
  wire sp_r_close = sp_r_last || (!sp_r_one_word && (sp_r_lane_hi == 3'b111));

  assign sp_rb_pop[0] = sp_r_emit && (sp_r_sel == PATH_CH0) && sp_r_close;
  assign sp_rb_pop[1] = sp_r_emit && (sp_r_sel == PATH_CH1) && sp_r_close;
  assign sp_rdq_pop = {
    sp_r_emit && sp_r_last && (sp_r_sel == PATH_ERR),
    sp_r_emit && sp_r_last && (sp_r_sel == PATH_CH1),
    sp_r_emit && sp_r_last && (sp_r_sel == PATH_CH0)
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_r_act_q  <= 1'b0;
      sp_r_path_q <= PATH_CH0;
      sp_r_last_q <= PATH_ERR;
      sp_r_cnt_q  <= {AXI_LEN_W{1'b0}};
      sp_r_lane_q <= 3'd0;
    end else if (sp_r_emit) begin
      sp_r_act_q  <= !sp_r_last;
      sp_r_path_q <= sp_r_sel;
      sp_r_cnt_q  <= sp_r_cnt - 1'b1;
      sp_r_lane_q <= sp_r_lane_next;
      if (sp_r_last) begin
        sp_r_last_q <= sp_r_sel;
      end
    end
  end

  // R BEAT
  wire [AXI_DATA_W-1:0] sp_r_data = sp_r_sel_err ? {AXI_DATA_W{1'b0}} :
      sp_r_sel[0] ? rb_data[2*AXI_DATA_W-1:AXI_DATA_W] : rb_data[AXI_DATA_W-1:0];
  wire [AXI_RESP_W-1:0] sp_r_resp = sp_r_sel_err ? sp_r_err_resp :
      rb_err[sp_r_sel[0]] ? RESP_SLVERR : RESP_OKAY;

  wire [RB_W-1:0] sp_r_out_data;
  els_sys_slice #(
      .WIDTH(RB_W)
  ) u_r_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sp_r_any && sp_r_data_ok),
      .in_ready (sp_r_out_ready),
      .in_data  ({sp_r_id, sp_r_data, sp_r_resp, sp_r_last}),
      .out_valid(s_rvalid),
      .out_ready(s_rready),
      .out_data (sp_r_out_data)
  );
  assign {s_rid, s_rdata, s_rresp, s_rlast} = sp_r_out_data;

endmodule
