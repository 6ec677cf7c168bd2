// XIP read port: AR acceptance, address lookup, beat walk and the R register.
module els_xip_port (
    clk,
    rst_n,
    x_arid,
    x_araddr,
    x_arlen,
    x_arsize,
    x_arburst,
    x_arvalid,
    x_arready,
    x_rid,
    x_rdata,
    x_rresp,
    x_rlast,
    x_rvalid,
    x_rready,
    pm_close,
    xp_ar_idle,
    rg_xip_flush,
    xp_xl_addr,
    ad_xl_hit,
    ad_xl_ok,
    ad_xl_cs,
    xp_bt_valid,
    xb_bt_ready,
    xp_bt_addr,
    xp_bt_cs,
    xp_bt_resp,
    xp_bt_first,
    xp_bt_end,
    xp_bt_id,
    xp_bt_last,
    xp_bt_pin,
    xp_bt_pin_line,
    xp_bt_old,
    xp_bt_keep,
    xp_bt_revisit,
    xp_la_valid,
    xp_la_addr,
    xp_la_cs,
    xb_la_pin,
    xb_la_line,
    xb_rd_valid,
    xp_rd_ready,
    xb_rd_id,
    xb_rd_data,
    xb_rd_resp,
    xb_rd_last
);

  `include "els_defs.vh"

  localparam integer MAX_AR = 4;  // ARs accepted and not yet answered in full
  localparam integer OUT_CNT_W = 3;
  localparam integer PAGE_OFF_W = 12;
  localparam integer WMASK_W = 7;  // wrap container minus one, up to 127
  localparam integer TXN_W = XIP_ID_W + AXI_ADDR_W + AXI_LEN_W + 2 + 1 + AXI_RESP_W + CS_IDX_W +
      1 + XIP_LINE_W;

  input wire clk;
  input wire rst_n;

  // AXI AR
  input wire [XIP_ID_W-1:0] x_arid;
  input wire [AXI_ADDR_W-1:0] x_araddr;
  input wire [AXI_LEN_W-1:0] x_arlen;
  input wire [AXI_SIZE_W-1:0] x_arsize;
  input wire [AXI_BURST_W-1:0] x_arburst;
  input wire x_arvalid;
  output wire x_arready;

  // AXI R
  output wire [XIP_ID_W-1:0] x_rid;
  output wire [AXI_DATA_W-1:0] x_rdata;
  output wire [AXI_RESP_W-1:0] x_rresp;
  output wire x_rlast;
  output wire x_rvalid;
  input wire x_rready;

  input wire pm_close;
  output wire xp_ar_idle;  // every accepted AR has had its last R beat
  input wire rg_xip_flush;

  // ADDRESS LOOKUP
  output wire [AXI_ADDR_W-1:0] xp_xl_addr;
  input wire ad_xl_hit;
  input wire ad_xl_ok;
  input wire [CS_IDX_W-1:0] ad_xl_cs;

  // BEATS TO THE BUFFER
  output wire xp_bt_valid;
  input wire xb_bt_ready;
  output wire [AXI_ADDR_W-1:0] xp_bt_addr;
  output wire [CS_IDX_W-1:0] xp_bt_cs;
  output wire [AXI_RESP_W-1:0] xp_bt_resp;  // decode outcome, OKAY reads a line
  output wire xp_bt_first;  // first beat of a line segment
  output wire xp_bt_end;  // last beat of a line segment
  output wire [XIP_ID_W-1:0] xp_bt_id;
  output wire xp_bt_last;
  output wire xp_bt_pin;
  output wire [XIP_LINE_W-1:0] xp_bt_pin_line;
  output wire xp_bt_old;  // burst decoded under the address map before the last flush
  output wire xp_bt_keep;  // segment whose line the burst visits again
  output wire xp_bt_revisit;  // segment back on the first line of the burst

  // LOOKAHEAD FILL OF THE FIRST LINE
  output wire xp_la_valid;
  output wire [AXI_ADDR_W-1:0] xp_la_addr;
  output wire [CS_IDX_W-1:0] xp_la_cs;
  input wire xb_la_pin;
  input wire [XIP_LINE_W-1:0] xb_la_line;

  // READ DATA FROM THE BUFFER
  input wire xb_rd_valid;
  output wire xp_rd_ready;
  input wire [XIP_ID_W-1:0] xb_rd_id;
  input wire [AXI_DATA_W-1:0] xb_rd_data;
  input wire [AXI_RESP_W-1:0] xb_rd_resp;
  input wire xb_rd_last;

  // PORT OPEN AFTER RESET
  reg xp_up_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xp_up_q <= 1'b0;
    end else begin
      xp_up_q <= 1'b1;
    end
  end

  // OUTSTANDING COUNT
  reg [OUT_CNT_W-1:0] xp_out_cnt_q;
  reg xp_ar_idle_q;
  wire xp_ar_fire = x_arvalid && x_arready;
  wire xp_r_done = x_rvalid && x_rready && x_rlast;
  wire [OUT_CNT_W-1:0] xp_out_cnt_d = xp_out_cnt_q + {{(OUT_CNT_W - 1) {1'b0}}, xp_ar_fire} -
      {{(OUT_CNT_W - 1) {1'b0}}, xp_r_done};

  // Idle follows the next count, so it is low in the cycle after an AR handshake
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xp_out_cnt_q <= {OUT_CNT_W{1'b0}};
      xp_ar_idle_q <= 1'b1;
    end else begin
      xp_out_cnt_q <= xp_out_cnt_d;
      xp_ar_idle_q <= (xp_out_cnt_d == {OUT_CNT_W{1'b0}});
    end
  end

  assign x_arready  = xp_up_q && !pm_close && (xp_out_cnt_q < MAX_AR[OUT_CNT_W-1:0]);
  assign xp_ar_idle = xp_ar_idle_q;

  // AR REGISTER
  reg xp_ar_valid_q;
  reg [XIP_ID_W-1:0] xp_ar_id_q;
  reg [AXI_ADDR_W-1:0] xp_ar_addr_q;
  reg [AXI_LEN_W-1:0] xp_ar_len_q;
  reg [AXI_SIZE_W-1:0] xp_ar_size_q;
  reg [AXI_BURST_W-1:0] xp_ar_burst_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xp_ar_valid_q <= 1'b0;
      xp_ar_id_q <= {XIP_ID_W{1'b0}};
      xp_ar_addr_q <= {AXI_ADDR_W{1'b0}};
      xp_ar_len_q <= {AXI_LEN_W{1'b0}};
      xp_ar_size_q <= {AXI_SIZE_W{1'b0}};
      xp_ar_burst_q <= BURST_INCR;
    end else begin
      xp_ar_valid_q <= xp_ar_fire;
      if (xp_ar_fire) begin
        xp_ar_id_q <= x_arid;
        xp_ar_addr_q <= x_araddr;
        xp_ar_len_q <= x_arlen;
        xp_ar_size_q <= x_arsize;
        xp_ar_burst_q <= x_arburst;
      end
    end
  end

  assign xp_xl_addr = xp_ar_addr_q;

  // BURST LEGALITY
  reg [2:0] xp_size_mask;
  always @* begin
    case (xp_ar_size_q[1:0])
      2'd0: xp_size_mask = 3'b000;
      2'd1: xp_size_mask = 3'b001;
      2'd2: xp_size_mask = 3'b011;
      default: xp_size_mask = 3'b111;
    endcase
  end

  wire xp_len_pow2 = (xp_ar_len_q == 8'd1) || (xp_ar_len_q == 8'd3) || (xp_ar_len_q == 8'd7) ||
      (xp_ar_len_q == 8'd15);
  wire [LEN_W-1:0] xp_incr_span = ({3'b000, xp_ar_len_q} << xp_ar_size_q[1:0]) |
      {8'd0, xp_size_mask & ~xp_ar_addr_q[2:0]};
  wire [PAGE_OFF_W:0] xp_incr_end = {1'b0, xp_ar_addr_q[PAGE_OFF_W-1:0]} + {2'b00, xp_incr_span};
  wire xp_is_incr = (xp_ar_burst_q == BURST_INCR);
  wire xp_is_wrap = (xp_ar_burst_q == BURST_WRAP);
  wire xp_bad = !(xp_is_incr || xp_is_wrap) || xp_ar_size_q[2] ||
      (xp_is_wrap && (!xp_len_pow2 || |(xp_ar_addr_q[2:0] & xp_size_mask))) ||
      (xp_is_incr && xp_incr_end[PAGE_OFF_W]);

  // An unmapped address answers DECERR before any burst check, as on the system port
  wire [AXI_RESP_W-1:0] xp_ar_resp = !ad_xl_hit ? RESP_DECERR :
      (xp_bad | !ad_xl_ok) ? RESP_SLVERR : RESP_OKAY;

  assign xp_la_valid = xp_ar_valid_q && (xp_ar_resp == RESP_OKAY);
  assign xp_la_addr = xp_ar_addr_q;
  assign xp_la_cs = ad_xl_cs;

  // TRANSACTION FIFO
  // A burst goes straight to the beat walk when nothing is queued ahead of it.
  wire [TXN_W-1:0] xp_ar_txn = {
    xp_ar_id_q,
    xp_ar_addr_q,
    xp_ar_len_q,
    xp_ar_size_q[1:0],
    xp_is_wrap,
    xp_ar_resp,
    ad_xl_cs,
    xb_la_pin,
    xb_la_line
  };
  wire xp_txn_empty;
  wire xp_txn_pop;
  wire xp_txn_bypass;
  wire [TXN_W-1:0] xp_txn_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // Full is read by the bound checker only
  wire xp_txn_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2:0] xp_txn_count;

  els_fifo #(
      .DEPTH (MAX_AR),
      .ADDR_W(2),
      .DATA_W(TXN_W)
  ) u_txn_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(xp_ar_valid_q && !xp_txn_bypass),
      .push_data(xp_ar_txn),
      .full(xp_txn_full),
      .pop(xp_txn_pop),
      .pop_data(xp_txn_head),
      .empty(xp_txn_empty),
      .count(xp_txn_count)
  );

  wire [XIP_ID_W-1:0] xp_head_id;
  wire [AXI_ADDR_W-1:0] xp_head_addr;
  wire [AXI_LEN_W-1:0] xp_head_len;
  wire [1:0] xp_head_size;  // larger sizes are refused at lookup
  wire xp_head_wrap;
  wire [AXI_RESP_W-1:0] xp_head_resp;
  wire [CS_IDX_W-1:0] xp_head_cs;
  wire xp_head_pin;
  wire [XIP_LINE_W-1:0] xp_head_pin_line;
  assign {xp_head_id, xp_head_addr, xp_head_len, xp_head_size, xp_head_wrap, xp_head_resp,
          xp_head_cs, xp_head_pin, xp_head_pin_line} = xp_txn_empty ? xp_ar_txn : xp_txn_head;
  wire xp_txn_avail = !xp_txn_empty || xp_ar_valid_q;

  // BEAT WALK
  reg xp_bt_valid_q;
  reg [AXI_ADDR_W-1:0] xp_bt_addr_q;
  reg [AXI_LEN_W-1:0] xp_bt_left_q;  // beats after this one
  reg [1:0] xp_bt_size_q;
  reg xp_bt_wrap_q;
  reg [WMASK_W-1:0] xp_bt_wmask_q;
  reg [XIP_ID_W-1:0] xp_bt_id_q;
  reg [AXI_RESP_W-1:0] xp_bt_resp_q;
  reg [CS_IDX_W-1:0] xp_bt_cs_q;
  reg xp_bt_first_q;
  reg xp_bt_pin_q;
  reg [XIP_LINE_W-1:0] xp_bt_pin_line_q;
  reg xp_bt_twice_q;  // wrap that leaves its first line mid-way and comes back
  reg [1:0] xp_bt_seg_q;  // line segments of the burst finished

  reg [PAGE_OFF_W-1:0] xp_beat_mask;
  always @* begin
    case (xp_bt_size_q)
      2'd0: xp_beat_mask = 12'h000;
      2'd1: xp_beat_mask = 12'h001;
      2'd2: xp_beat_mask = 12'h003;
      default: xp_beat_mask = 12'h007;
    endcase
  end

  wire [PAGE_OFF_W-1:0] xp_wmask = {5'd0, xp_bt_wmask_q};
  wire [PAGE_OFF_W-1:0] xp_inc_addr = (xp_bt_addr_q[PAGE_OFF_W-1:0] & ~xp_beat_mask) +
      (12'd1 << xp_bt_size_q);
  wire [PAGE_OFF_W-1:0] xp_next_off = xp_bt_wrap_q ?
      ((xp_bt_addr_q[PAGE_OFF_W-1:0] & ~xp_wmask) | (xp_inc_addr & xp_wmask)) : xp_inc_addr;
  wire xp_next_line = (xp_next_off[PAGE_OFF_W-1:XIP_LINE_LG] !=
                       xp_bt_addr_q[PAGE_OFF_W-1:XIP_LINE_LG]);
  wire xp_bt_is_last = (xp_bt_left_q == {AXI_LEN_W{1'b0}});

  wire xp_bt_fire = xp_bt_valid_q && xb_bt_ready;
  wire xp_bt_take = !xp_bt_valid_q || (xp_bt_fire && xp_bt_is_last);
  assign xp_txn_pop = xp_bt_take && !xp_txn_empty;
  assign xp_txn_bypass = xp_bt_take && xp_txn_empty;

  // Wrap lengths are powers of two, so the container mask needs no adder
  wire [WMASK_W-1:0] xp_head_wmask = ({3'b000, xp_head_len[3:0]} << xp_head_size) |
      (7'h07 >> (2'd3 - xp_head_size));

  // A container spans two lines at most, so only the first line can be visited twice
  wire xp_head_twice = xp_head_wrap && xp_head_wmask[WMASK_W-1] &&
      (xp_head_addr[XIP_LINE_LG-1:0] != {XIP_LINE_LG{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xp_bt_valid_q <= 1'b0;
      xp_bt_addr_q <= {AXI_ADDR_W{1'b0}};
      xp_bt_left_q <= {AXI_LEN_W{1'b0}};
      xp_bt_size_q <= 2'd0;
      xp_bt_wrap_q <= 1'b0;
      xp_bt_wmask_q <= {WMASK_W{1'b0}};
      xp_bt_id_q <= {XIP_ID_W{1'b0}};
      xp_bt_resp_q <= RESP_OKAY;
      xp_bt_cs_q <= {CS_IDX_W{1'b0}};
      xp_bt_first_q <= 1'b0;
      xp_bt_pin_q <= 1'b0;
      xp_bt_pin_line_q <= {XIP_LINE_W{1'b0}};
      xp_bt_twice_q <= 1'b0;
      xp_bt_seg_q <= 2'd0;
    end else if (xp_bt_take) begin
      xp_bt_valid_q <= xp_txn_avail;
      if (xp_txn_avail) begin
        xp_bt_addr_q <= xp_head_addr;
        xp_bt_left_q <= xp_head_len;
        xp_bt_size_q <= xp_head_size;
        xp_bt_wrap_q <= xp_head_wrap;
        xp_bt_wmask_q <= xp_head_wmask;
        xp_bt_id_q <= xp_head_id;
        xp_bt_resp_q <= xp_head_resp;
        xp_bt_cs_q <= xp_head_cs;
        xp_bt_first_q <= 1'b1;
        xp_bt_pin_q <= xp_head_pin;
        xp_bt_pin_line_q <= xp_head_pin_line;
        xp_bt_twice_q <= xp_head_twice;
        xp_bt_seg_q <= 2'd0;
      end
    end else if (xp_bt_fire) begin
      xp_bt_addr_q  <= {xp_bt_addr_q[AXI_ADDR_W-1:PAGE_OFF_W], xp_next_off};
      xp_bt_left_q  <= xp_bt_left_q - 1'b1;
      xp_bt_first_q <= xp_next_line;
      xp_bt_pin_q   <= 1'b0;
      if (xp_next_line) begin
        xp_bt_seg_q <= xp_bt_seg_q + 1'b1;
      end
    end
  end

  // BURSTS DECODED BEFORE A FLUSH
  // Bursts leave the beat walk in AR order, so the ones decoded under the old map are
  // the first xp_old_q of those queued. A line such a burst allocates must not be hit
  // by reads decoded under the new map.
  reg [OUT_CNT_W-1:0] xp_old_q;
  wire xp_bt_done = xp_bt_fire && xp_bt_is_last;
  wire [OUT_CNT_W-1:0] xp_queued = {2'b00, xp_ar_valid_q} + xp_txn_count + {2'b00, xp_bt_valid_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xp_old_q <= {OUT_CNT_W{1'b0}};
    end else if (rg_xip_flush) begin
      xp_old_q <= xp_queued - {2'b00, xp_bt_done};
    end else if (xp_bt_done && (xp_old_q != {OUT_CNT_W{1'b0}})) begin
      xp_old_q <= xp_old_q - 1'b1;
    end
  end

  assign xp_bt_valid = xp_bt_valid_q;
  assign xp_bt_addr = xp_bt_addr_q;
  assign xp_bt_cs = xp_bt_cs_q;
  assign xp_bt_resp = xp_bt_resp_q;
  assign xp_bt_first = xp_bt_first_q;
  assign xp_bt_end = xp_bt_is_last || xp_next_line;
  assign xp_bt_id = xp_bt_id_q;
  assign xp_bt_last = xp_bt_is_last;
  assign xp_bt_pin = xp_bt_pin_q;
  assign xp_bt_pin_line = xp_bt_pin_line_q;
  assign xp_bt_old = (xp_old_q != {OUT_CNT_W{1'b0}});
  assign xp_bt_keep = xp_bt_twice_q && (xp_bt_seg_q == 2'd0);
  assign xp_bt_revisit = xp_bt_twice_q && (xp_bt_seg_q == 2'd2);

  // R REGISTER AND SKID
  // The buffer sees a registered ready, so x_rready reaches no line state. A beat taken
  // while R is stalled waits in the skid register and goes out first when R frees.
  reg xp_r_valid_q;
  reg [XIP_ID_W-1:0] xp_r_id_q;
  reg [AXI_DATA_W-1:0] xp_r_data_q;
  reg [AXI_RESP_W-1:0] xp_r_resp_q;
  reg xp_r_last_q;
  reg xp_sk_valid_q;
  reg [XIP_ID_W-1:0] xp_sk_id_q;
  reg [AXI_DATA_W-1:0] xp_sk_data_q;
  reg [AXI_RESP_W-1:0] xp_sk_resp_q;
  reg xp_sk_last_q;

  wire xp_r_free = !xp_r_valid_q || x_rready;
  wire xp_rd_take = xb_rd_valid && !xp_sk_valid_q;
  assign xp_rd_ready = !xp_sk_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xp_r_valid_q <= 1'b0;
      xp_r_id_q <= {XIP_ID_W{1'b0}};
      xp_r_resp_q <= RESP_OKAY;
      xp_r_last_q <= 1'b0;
      xp_sk_valid_q <= 1'b0;
      xp_sk_id_q <= {XIP_ID_W{1'b0}};
      xp_sk_resp_q <= RESP_OKAY;
      xp_sk_last_q <= 1'b0;
    end else if (xp_r_free) begin
      xp_r_valid_q  <= xp_sk_valid_q || xb_rd_valid;
      xp_sk_valid_q <= 1'b0;
      if (xp_sk_valid_q) begin
        xp_r_id_q   <= xp_sk_id_q;
        xp_r_resp_q <= xp_sk_resp_q;
        xp_r_last_q <= xp_sk_last_q;
      end else if (xb_rd_valid) begin
        xp_r_id_q   <= xb_rd_id;
        xp_r_resp_q <= xb_rd_resp;
        xp_r_last_q <= xb_rd_last;
      end
    end else if (xp_rd_take) begin
      xp_sk_valid_q <= 1'b1;
      xp_sk_id_q <= xb_rd_id;
      xp_sk_resp_q <= xb_rd_resp;
      xp_sk_last_q <= xb_rd_last;
    end
  end

  always @(posedge clk) begin
    if (xp_r_free && xp_sk_valid_q) begin
      xp_r_data_q <= xp_sk_data_q;
    end else if (xp_r_free && xb_rd_valid) begin
      xp_r_data_q <= xb_rd_data;
    end
    if (!xp_r_free && xp_rd_take) begin
      xp_sk_data_q <= xb_rd_data;
    end
  end

  assign x_rvalid = xp_r_valid_q;
  assign x_rid = xp_r_id_q;
  assign x_rdata = xp_r_data_q;
  assign x_rresp = xp_r_resp_q;
  assign x_rlast = xp_r_last_q;

endmodule
