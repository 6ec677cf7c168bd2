// System port write requests: one per 512-byte chunk once its words are in, then B in AW order.
module els_sys_wreq (
    clk,
    rst_n,
    push_valid,
    push_err,
    push_resp,
    push_id,
    push_cs,
    push_addr,
    push_len,
    push_wrap_lg,
    push_wrap,
    push_end,
    chunk_done,
    chunk_refused,
    chunk_skipped,
    sp_wrq_valid,
    ad_wrq_ready,
    sp_wrq_cs,
    sp_wrq_addr,
    sp_wrq_len,
    sp_wrq_wrap_lg,
    sp_wrq_id,
    s_bid,
    s_bresp,
    s_bvalid,
    s_bready
);

  `include "els_defs.vh"

  localparam integer PAGE_OFF_W = 12;
  localparam integer CHUNK_OFF_W = WRITE_CHUNK_LG;
  localparam integer EV_W = 6;  // up to 8 writes of 5 chunks
  localparam integer EV_DEPTH = 64;
  localparam integer FIFO_DEPTH = 8;  // one entry per outstanding write
  localparam integer FIFO_AW = 3;

  // Request entry: error, resp, id, cs, start, length, wrap log2, wrap, INCR end
  localparam integer QD_W = 1 + AXI_RESP_W + SYS_ID_W + CS_IDX_W + AXI_ADDR_W + LEN_W +
      WRAP_LG_W + 1 + PAGE_OFF_W;
  // B entry: id, resp
  localparam integer BD_W = SYS_ID_W + AXI_RESP_W;

  input wire clk;
  input wire rst_n;

  // WRITES IN AW ORDER
  input wire push_valid;
  input wire push_err;  // answered locally with push_resp
  input wire [AXI_RESP_W-1:0] push_resp;
  input wire [SYS_ID_W-1:0] push_id;
  input wire [CS_IDX_W-1:0] push_cs;
  input wire [AXI_ADDR_W-1:0] push_addr;  // range start
  input wire [LEN_W-1:0] push_len;  // range length of a wrap
  input wire [WRAP_LG_W-1:0] push_wrap_lg;
  input wire push_wrap;
  input wire [PAGE_OFF_W-1:0] push_end;  // last byte of an INCR range inside its page

  // COMPLETION EVENTS FROM THE W PATH
  input wire chunk_done;
  input wire chunk_refused;  // with chunk_done: the chunk's words were dropped
  output wire chunk_skipped;  // a refused chunk leaves the request register

  // WRITE CHUNK REQUEST TO THE DECODER
  output wire sp_wrq_valid;
  input wire ad_wrq_ready;
  output wire [CS_IDX_W-1:0] sp_wrq_cs;
  output wire [AXI_ADDR_W-1:0] sp_wrq_addr;
  output wire [LEN_W-1:0] sp_wrq_len;
  output wire [WRAP_LG_W-1:0] sp_wrq_wrap_lg;
  output wire [SYS_ID_W-1:0] sp_wrq_id;

  // AXI B
  output wire [SYS_ID_W-1:0] s_bid;
  output wire [AXI_RESP_W-1:0] s_bresp;
  output wire s_bvalid;
  input wire s_bready;

  // REQUEST QUEUE
  wire sp_qq_pop;
  wire sp_qq_empty;
  wire [QD_W-1:0] sp_qq_head;

  /* verilator lint_off PINCONNECTEMPTY */
  // Never full: at most eight writes are outstanding
  els_fifo #(
      .DEPTH (FIFO_DEPTH),
      .ADDR_W(FIFO_AW),
      .DATA_W(QD_W)
  ) u_qq (
      .clk(clk),
      .rst_n(rst_n),
      .push(push_valid),
      .push_data({
        push_err,
        push_resp,
        push_id,
        push_cs,
        push_addr,
        push_len,
        push_wrap_lg,
        push_wrap,
        push_end
      }),
      .full(),
      .pop(sp_qq_pop),
      .pop_data(sp_qq_head),
      .empty(sp_qq_empty),
      .count()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Completion events in write order: a chunk fully pushed, or a refused write fully dropped
  reg [EV_W-1:0] sp_ev_cnt_q;
  wire sp_ev_inc = chunk_done;
  wire sp_ev_dec;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_ev_cnt_q <= {EV_W{1'b0}};
    end else if (sp_ev_inc && !sp_ev_dec) begin
      sp_ev_cnt_q <= sp_ev_cnt_q + 1'b1;
    end else if (!sp_ev_inc && sp_ev_dec) begin
      sp_ev_cnt_q <= sp_ev_cnt_q - 1'b1;
    end
  end

  // REFUSED FLAG PER EVENT
  reg [EV_DEPTH-1:0] sp_ev_bad_q;
  reg [EV_W-1:0] sp_ev_wr_q;
  reg [EV_W-1:0] sp_ev_rd_q;
  wire sp_ev_bad = sp_ev_bad_q[sp_ev_rd_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_ev_bad_q <= {EV_DEPTH{1'b0}};
      sp_ev_wr_q  <= {EV_W{1'b0}};
      sp_ev_rd_q  <= {EV_W{1'b0}};
    end else begin
      if (sp_ev_inc) begin
        sp_ev_bad_q[sp_ev_wr_q] <= chunk_refused;
        sp_ev_wr_q <= sp_ev_wr_q + 1'b1;
      end
      if (sp_ev_dec) begin
        sp_ev_rd_q <= sp_ev_rd_q + 1'b1;
      end
    end
  end

  // CHUNK OF THE OLDEST WRITE
  wire sp_q_err;
  wire [AXI_RESP_W-1:0] sp_q_resp;
  wire [SYS_ID_W-1:0] sp_q_id;
  wire [CS_IDX_W-1:0] sp_q_cs;
  wire [AXI_ADDR_W-1:0] sp_q_addr;
  wire [LEN_W-1:0] sp_q_len;
  wire [WRAP_LG_W-1:0] sp_q_wrap_lg;
  wire sp_q_wrap;
  wire [PAGE_OFF_W-1:0] sp_q_end;
  assign {sp_q_err, sp_q_resp, sp_q_id, sp_q_cs, sp_q_addr, sp_q_len, sp_q_wrap_lg, sp_q_wrap,
      sp_q_end} = sp_qq_head;

  reg sp_q_first_q;
  reg sp_wrq_bad_q;  // a chunk of the current write was refused
  reg sp_wrq_skip_q;  // the request register holds a refused chunk
  wire sp_q_bad = !sp_q_first_q && sp_wrq_bad_q;  // an earlier chunk of this write was refused
  reg [PAGE_OFF_W-1:CHUNK_OFF_W] sp_q_block_q;  // 512-byte block of the next chunk

  wire [PAGE_OFF_W-1:CHUNK_OFF_W] sp_q_block = sp_q_first_q ?
      sp_q_addr[PAGE_OFF_W-1:CHUNK_OFF_W] : sp_q_block_q;
  wire [CHUNK_OFF_W-1:0] sp_q_off = sp_q_first_q ? sp_q_addr[CHUNK_OFF_W-1:0] : {CHUNK_OFF_W{1'b0}};
  wire sp_q_same_block = (sp_q_block == sp_q_end[PAGE_OFF_W-1:CHUNK_OFF_W]);
  wire sp_q_last = sp_q_wrap || sp_q_same_block;
  wire [CHUNK_OFF_W-1:0] sp_q_stop = sp_q_same_block ? sp_q_end[CHUNK_OFF_W-1:0] :
      {CHUNK_OFF_W{1'b1}};
  wire [CHUNK_OFF_W-1:0] sp_q_chunk_len = sp_q_stop - sp_q_off;

  // REQUEST REGISTER
  reg sp_wrq_valid_q;
  reg sp_wrq_local_q;  // refused write or chunk, completes without the decoder
  reg sp_wrq_last_q;
  reg [AXI_RESP_W-1:0] sp_wrq_resp_q;
  reg [SYS_ID_W-1:0] sp_wrq_id_q;
  reg [CS_IDX_W-1:0] sp_wrq_cs_q;
  reg [AXI_ADDR_W-1:0] sp_wrq_addr_q;
  reg [LEN_W-1:0] sp_wrq_len_q;
  reg [WRAP_LG_W-1:0] sp_wrq_wrap_lg_q;

  wire sp_wrq_done = sp_wrq_valid_q && (sp_wrq_local_q || ad_wrq_ready);
  wire sp_q_load = (!sp_wrq_valid_q || sp_wrq_done) && !sp_qq_empty &&
      (sp_ev_cnt_q != {EV_W{1'b0}});

  assign sp_ev_dec = sp_q_load;
  assign sp_qq_pop = sp_q_load && (sp_q_err || sp_q_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_q_first_q <= 1'b1;
      sp_q_block_q <= {(PAGE_OFF_W - CHUNK_OFF_W) {1'b0}};
      sp_wrq_valid_q <= 1'b0;
      sp_wrq_local_q <= 1'b0;
      sp_wrq_last_q <= 1'b0;
      sp_wrq_resp_q <= RESP_OKAY;
      sp_wrq_id_q <= {SYS_ID_W{1'b0}};
      sp_wrq_bad_q <= 1'b0;
      sp_wrq_skip_q <= 1'b0;
    end else begin
      if (sp_q_load) begin
        sp_q_first_q <= sp_q_err || sp_q_last;
        sp_q_block_q <= sp_q_block + 1'b1;
        sp_wrq_valid_q <= 1'b1;
        sp_wrq_local_q <= sp_q_err || sp_ev_bad;
        sp_wrq_last_q <= sp_q_err || sp_q_last;
        sp_wrq_resp_q <= (!sp_q_err && (sp_ev_bad || sp_q_bad)) ? RESP_SLVERR : sp_q_resp;
        sp_wrq_id_q <= sp_q_id;
        sp_wrq_bad_q <= !(sp_q_err || sp_q_last) && (sp_ev_bad || sp_q_bad);
        sp_wrq_skip_q <= !sp_q_err && sp_ev_bad;
      end else if (sp_wrq_done) begin
        sp_wrq_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (sp_q_load) begin
      sp_wrq_cs_q <= sp_q_cs;
      sp_wrq_addr_q <= {sp_q_addr[AXI_ADDR_W-1:PAGE_OFF_W], sp_q_block, sp_q_off};
      sp_wrq_len_q <= sp_q_wrap ? sp_q_len : {{(LEN_W - CHUNK_OFF_W) {1'b0}}, sp_q_chunk_len};
      sp_wrq_wrap_lg_q <= sp_q_wrap_lg;
    end
  end

  assign sp_wrq_valid = sp_wrq_valid_q && !sp_wrq_local_q;
  assign chunk_skipped = sp_wrq_done && sp_wrq_skip_q;
  assign sp_wrq_cs = sp_wrq_cs_q;
  assign sp_wrq_addr = sp_wrq_addr_q;
  assign sp_wrq_len = sp_wrq_len_q;
  assign sp_wrq_wrap_lg = sp_wrq_wrap_lg_q;
  assign sp_wrq_id = sp_wrq_id_q;

  // B QUEUE AND OUTPUT
  wire sp_bq_push = sp_wrq_done && sp_wrq_last_q;
  wire sp_bq_empty;
  wire [BD_W-1:0] sp_bq_head;
  reg sp_b_valid_q;
  reg [BD_W-1:0] sp_b_data_q;

  wire sp_b_load = (!sp_b_valid_q || s_bready) && !sp_bq_empty;

  /* verilator lint_off PINCONNECTEMPTY */
  els_fifo #(
      .DEPTH (FIFO_DEPTH),
      .ADDR_W(FIFO_AW),
      .DATA_W(BD_W)
  ) u_bq (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (sp_bq_push),
      .push_data({sp_wrq_id_q, sp_wrq_resp_q}),
      .full     (),
      .pop      (sp_b_load),
      .pop_data (sp_bq_head),
      .empty    (sp_bq_empty),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_b_valid_q <= 1'b0;
      sp_b_data_q  <= {BD_W{1'b0}};
    end else if (sp_b_load) begin
      sp_b_valid_q <= 1'b1;
      sp_b_data_q  <= sp_bq_head;
    end else if (s_bready) begin
      sp_b_valid_q <= 1'b0;
    end
  end

  assign s_bvalid = sp_b_valid_q;
  assign {s_bid, s_bresp} = sp_b_data_q;

endmodule
