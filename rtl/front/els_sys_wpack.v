// System port W path: packs beats into 64-bit buffer words and routes them to a channel.
module els_sys_wpack (
    clk,
    rst_n,
    w_open,
    s_wdata,
    s_wstrb,
    s_wvalid,
    s_wready,
    push_valid,
    push_drop,
    push_cs,
    push_addr,
    push_size,
    push_len,
    push_incr,
    push_one_word,
    push_cmask,
    sp_wb_load,
    sp_wb_push,
    sp_wb_data,
    sp_wb_strb,
    wb_ready,
    ad_cs_ok,
    ad_cs_held,
    chunk_start,
    chunk_done,
    chunk_refused
);

  `include "els_defs.vh"

  localparam integer CHUNK_OFF_W = WRITE_CHUNK_LG;
  localparam integer FIFO_DEPTH = 8;  // one entry per outstanding write
  localparam integer FIFO_AW = 3;

  // Write entry: drop, CS, address bits, size, beats-1, incr, one-word wrap, container mask
  localparam integer WD_W = 1 + CS_IDX_W + CHUNK_OFF_W + 2 + AXI_LEN_W + 1 + 1 + 3;
  // W slice payload
  localparam integer W_W = AXI_DATA_W + AXI_STRB_W;

  input wire clk;
  input wire rst_n;

  // AXI W, open while an accepted write is owed data
  input wire w_open;
  input wire [AXI_DATA_W-1:0] s_wdata;
  input wire [AXI_STRB_W-1:0] s_wstrb;
  input wire s_wvalid;
  output wire s_wready;

  // WRITES IN AW ORDER
  input wire push_valid;
  input wire push_drop;  // refused write, beats are dropped
  input wire [CS_IDX_W-1:0] push_cs;
  input wire [CHUNK_OFF_W-1:0] push_addr;  // start address inside its 512-byte block
  input wire [1:0] push_size;
  input wire [AXI_LEN_W-1:0] push_len;
  input wire push_incr;
  input wire push_one_word;  // wrap container of 8 bytes or less
  input wire [2:0] push_cmask;  // container mask inside a word

  // WRITE BUFFERS
  output wire [NUM_CH-1:0] sp_wb_load;  // pushed from the next cycle on
  output wire [NUM_CH-1:0] sp_wb_push;
  output wire [AXI_DATA_W-1:0] sp_wb_data;
  output wire [AXI_STRB_W-1:0] sp_wb_strb;
  input wire [NUM_CH-1:0] wb_ready;

  // CS STATE WHEN A CHUNK'S DATA STARTS
  input wire [NUM_CS-1:0] ad_cs_ok;
  input wire [NUM_CS-1:0] ad_cs_held;  // a commit holds new chunks of its channel

  // First beat of a chunk taken for a usable CS, per channel
  output wire [NUM_CH-1:0] chunk_start;

  // One pulse per chunk whose last word was pushed, per refused write fully dropped, or per
  // chunk dropped because its CS was not usable when its data started
  output wire chunk_done;
  output wire chunk_refused;

  integer i;

  // W SLICE
  wire sp_w_in_ready;
  wire sp_w_s1_valid;
  wire sp_w_s1_ready;
  wire [W_W-1:0] sp_w_s1_data;

  assign s_wready = w_open && sp_w_in_ready;

  els_sys_slice #(
      .WIDTH(W_W)
  ) u_w_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_wvalid && w_open),
      .in_ready (sp_w_in_ready),
      .in_data  ({s_wdata, s_wstrb}),
      .out_valid(sp_w_s1_valid),
      .out_ready(sp_w_s1_ready),
      .out_data (sp_w_s1_data)
  );

  wire [AXI_DATA_W-1:0] sp_w_s1_wdata;
  wire [AXI_STRB_W-1:0] sp_w_s1_wstrb;
  assign {sp_w_s1_wdata, sp_w_s1_wstrb} = sp_w_s1_data;

  // WRITE QUEUE
  wire sp_wq_pop;
  wire sp_wq_empty;
  wire [WD_W-1:0] sp_wq_head;

  /* verilator lint_off PINCONNECTEMPTY */
  // Never full: at most eight writes are outstanding
  els_fifo #(
      .DEPTH (FIFO_DEPTH),
      .ADDR_W(FIFO_AW),
      .DATA_W(WD_W)
  ) u_wq (
      .clk(clk),
      .rst_n(rst_n),
      .push(push_valid),
      .push_data({
        push_drop, push_cs, push_addr, push_size, push_len, push_incr, push_one_word, push_cmask
      }),
      .full(),
      .pop(sp_wq_pop),
      .pop_data(sp_wq_head),
      .empty(sp_wq_empty),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // CURRENT WRITE
  wire sp_w_drop;
  wire [CS_IDX_W-1:0] sp_w_cs;
  wire [CHUNK_OFF_W-1:0] sp_w_addr0;
  wire [1:0] sp_w_size;
  wire [AXI_LEN_W-1:0] sp_w_len;
  wire sp_w_incr;
  wire sp_w_one_word;
  wire [2:0] sp_w_cmask;
  assign {sp_w_drop, sp_w_cs, sp_w_addr0, sp_w_size, sp_w_len, sp_w_incr, sp_w_one_word, sp_w_cmask} =
      sp_wq_head;

  reg sp_w_act_q;
  reg [CHUNK_OFF_W-1:0] sp_w_addr_q;
  reg [AXI_LEN_W-1:0] sp_w_cnt_q;
  reg [AXI_DATA_W-1:0] sp_w_acc_data_q;
  reg [AXI_STRB_W-1:0] sp_w_acc_strb_q;

  wire [CHUNK_OFF_W-1:0] sp_w_addr = sp_w_act_q ? sp_w_addr_q : sp_w_addr0;
  wire [AXI_LEN_W-1:0] sp_w_cnt = sp_w_act_q ? sp_w_cnt_q : sp_w_len;
  wire [2:0] sp_w_lane = sp_w_addr[2:0];

  reg [2:0] sp_w_size_mask;
  always @* begin
    case (sp_w_size)
      2'd0: sp_w_size_mask = 3'b000;
      2'd1: sp_w_size_mask = 3'b001;
      2'd2: sp_w_size_mask = 3'b011;
      default: sp_w_size_mask = 3'b111;
    endcase
  end

  // BEAT ADDRESS STEP
  wire [2:0] sp_w_lane_hi = sp_w_lane | sp_w_size_mask;
  wire sp_w_last = (sp_w_cnt == {AXI_LEN_W{1'b0}});
  wire [CHUNK_OFF_W:0] sp_w_sum = {1'b0, sp_w_addr[CHUNK_OFF_W-1:3], sp_w_lane_hi} + 1'b1;
  wire [CHUNK_OFF_W-1:0] sp_w_addr_next = sp_w_incr ? sp_w_sum[CHUNK_OFF_W-1:0] :
      {sp_w_addr[CHUNK_OFF_W-1:3], (sp_w_lane & ~sp_w_cmask) | (sp_w_sum[2:0] & sp_w_cmask)};
  wire sp_w_close = sp_w_last || (!sp_w_one_word && (sp_w_lane_hi == 3'b111));
  wire sp_w_chunk_end = sp_w_last || (sp_w_incr && sp_w_sum[CHUNK_OFF_W]);

  // Strobes outside the beat's own byte lanes are dropped
  reg [AXI_STRB_W-1:0] sp_w_lanes;
  always @* begin
    for (i = 0; i < AXI_STRB_W; i = i + 1) begin
      sp_w_lanes[i] = (i >= sp_w_lane) && (i <= sp_w_lane_hi);
    end
  end
  wire [AXI_STRB_W-1:0] sp_w_strb = sp_w_s1_wstrb & sp_w_lanes;

  // WORD MERGE
  reg  [AXI_DATA_W-1:0] sp_w_merge_data;
  always @* begin
    for (i = 0; i < AXI_STRB_W; i = i + 1) begin
      sp_w_merge_data[8*i+:8] = sp_w_strb[i] ? sp_w_s1_wdata[8*i+:8] :
          sp_w_acc_strb_q[i] ? sp_w_acc_data_q[8*i+:8] : 8'h00;
    end
  end
  wire [AXI_STRB_W-1:0] sp_w_merge_strb = sp_w_strb | sp_w_acc_strb_q;

  // PACKED WORD REGISTER
  reg sp_pk_valid_q;
  reg sp_pk_ch_q;
  reg sp_pk_chunk_end_q;
  reg [AXI_DATA_W-1:0] sp_pk_data_q;
  reg [AXI_STRB_W-1:0] sp_pk_strb_q;

  wire sp_pk_fire = sp_pk_valid_q && wb_ready[sp_pk_ch_q];
  wire sp_pk_free = !sp_pk_valid_q || sp_pk_fire;

  // CHUNK CHECK
  // A chunk is checked against EN and VALID of its CS when its first beat is taken, and the
  // beat waits while a commit holds new chunks of the channel. A chunk of an unusable CS is
  // dropped here, before any of its words reach the write buffer, and answered with SLVERR.
  reg sp_w_start_q;  // next beat starts a chunk
  reg sp_w_bad_q;
  wire sp_w_ch = sp_w_cs[CS_IDX_W-1];
  wire sp_w_wait = sp_w_start_q && !sp_w_drop && ad_cs_held[sp_w_cs];
  wire sp_w_bad = sp_w_start_q ? (!sp_w_drop && !ad_cs_ok[sp_w_cs]) : sp_w_bad_q;
  wire sp_w_skip = sp_w_drop || sp_w_bad;

  // A dropped beat waits for an empty word register, so its event never passes a chunk's
  wire sp_w_take = sp_w_s1_valid && !sp_wq_empty && !sp_w_wait &&
      (sp_w_skip ? !sp_pk_valid_q : (!sp_w_close || sp_pk_free));
  wire sp_w_load = sp_w_take && !sp_w_skip && sp_w_close;

  assign sp_w_s1_ready = sp_w_take;
  assign sp_wq_pop = sp_w_take && sp_w_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_w_act_q <= 1'b0;
      sp_w_addr_q <= {CHUNK_OFF_W{1'b0}};
      sp_w_cnt_q <= {AXI_LEN_W{1'b0}};
      sp_w_acc_strb_q <= {AXI_STRB_W{1'b0}};
      sp_w_start_q <= 1'b1;
      sp_w_bad_q <= 1'b0;
    end else if (sp_w_take) begin
      sp_w_act_q   <= !sp_w_last;
      sp_w_addr_q  <= sp_w_addr_next;
      sp_w_cnt_q   <= sp_w_cnt - 1'b1;
      sp_w_start_q <= sp_w_chunk_end;
      sp_w_bad_q   <= sp_w_bad;
      if (!sp_w_skip) begin
        sp_w_acc_strb_q <= sp_w_close ? {AXI_STRB_W{1'b0}} : sp_w_merge_strb;
      end
    end
  end

  always @(posedge clk) begin
    if (sp_w_take && !sp_w_skip && !sp_w_close) begin
      sp_w_acc_data_q <= sp_w_merge_data;
    end
    if (sp_w_load) begin
      sp_pk_data_q <= sp_w_merge_data;
      sp_pk_strb_q <= sp_w_merge_strb;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_pk_valid_q <= 1'b0;
      sp_pk_ch_q <= 1'b0;
      sp_pk_chunk_end_q <= 1'b0;
    end else if (sp_w_load) begin
      sp_pk_valid_q <= 1'b1;
      sp_pk_ch_q <= sp_w_ch;
      sp_pk_chunk_end_q <= sp_w_chunk_end;
    end else if (sp_pk_fire) begin
      sp_pk_valid_q <= 1'b0;
    end
  end

  assign sp_wb_load = {sp_w_load && sp_w_ch, sp_w_load && !sp_w_ch};
  assign sp_wb_push = {sp_pk_fire && sp_pk_ch_q, sp_pk_fire && !sp_pk_ch_q};
  assign sp_wb_data = sp_pk_data_q;
  assign sp_wb_strb = sp_pk_strb_q;
  wire sp_w_first = sp_w_take && sp_w_start_q && !sp_w_skip;
  assign chunk_start = {sp_w_first && sp_w_ch, sp_w_first && !sp_w_ch};
  assign chunk_refused = sp_w_take && !sp_w_drop && sp_w_bad && sp_w_chunk_end;
  assign chunk_done = (sp_pk_fire && sp_pk_chunk_end_q) || (sp_w_take && sp_w_drop && sp_w_last) ||
      chunk_refused;

endmodule
