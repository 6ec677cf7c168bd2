// Scheduler issue side: pick, fetch, chaining, op register, maintenance slot and completions.
module els_sched_issue (
    clk,
    rst_n,
    cfg_lat,
    cfg_ck_div,
    cfg_page_lg,
    cfg_cs_max,
    sc_hold,
    sc_block,
    sc_idle,
    rb_free,
    sc_rsv_valid,
    sc_rsv_words,
    sc_op_valid,
    sq_op_ready,
    sc_op_kind,
    sc_op_chain,
    sc_op_cs,
    sc_op_tmpl,
    sc_op_addr,
    sc_op_len,
    sc_op_dest,
    sc_op_tag,
    sc_op_first,
    sc_op_last,
    sc_op_rsv,
    sc_op_strobe,
    sc_op_deskew,
    sq_burst_open,
    sq_idle,
    rp_cpl_valid,
    rp_cpl_status,
    rp_cpl_bytes,
    mt_valid,
    mt_ready,
    mt_kind,
    mt_cs,
    mt_tmpl,
    mt_addr,
    mt_len,
    mt_dest,
    mt_strobe,
    mt_deskew,
    sc_empty,
    sc_run_q,
    sc_rd_rdy_q,
    sc_wr_rdy_q,
    sc_wr_prio_q,
    sc_cs_q,
    sc_rewound_q,
    sc_pk_idx_q,
    sc_pk_pos,
    sc_pk_rem,
    sc_pk_addr,
    sc_pk_wlg,
    sc_pk_dwrap,
    sc_pk_failed,
    sc_pk_write,
    sc_pk_cs,
    sc_pk_src,
    sc_pk_tag,
    sc_pk_started,
    sc_issue,
    sc_issue_leave,
    sc_op_idx_q,
    sc_op_pos_next_q,
    sc_op_rem_next_q,
    sc_cpl_done,
    sc_cpl_rewind,
    sc_cpl_fail,
    sc_cpl_idx,
    sc_cpl_pos,
    sc_cpl_rem
);

  `include "els_defs.vh"

  localparam integer POS_W = DEV_ADDR_W + 1;  // unrolled position, a wrap runs past its container
  localparam integer CNT_W = LEN_W + 1;  // 0 to 2048 bytes
  localparam integer ROOM_W = CS_MAX_W;  // data bytes left in a burst
  localparam integer PER_W = CS_MAX_W - 1;
  localparam integer CPL_INFO_W = 1 + 1 + QUEUE_IDX_W + POS_W + CNT_W + CNT_W;
  localparam integer CPL_FIFO_AW = 3;
  localparam integer CPL_FIFO_DEPTH = 8;
  localparam [QUEUE_DEPTH-1:0] NONE = {QUEUE_DEPTH{1'b0}};
  localparam [CNT_W-1:0] CNT_ZERO = {CNT_W{1'b0}};
  localparam integer CS_FIXED_INT = CA_PERIODS_MAX + TAIL_PERIODS;
  localparam [PER_W-1:0] CS_FIXED_PERIODS = CS_FIXED_INT[PER_W-1:0];
  localparam [ROOM_W-1:0] CS_MIN_ROOM = 2;

  input wire clk;
  input wire rst_n;

  // CONFIGURATION OF THE TWO CS
  input wire [CS_PER_CH*LAT_W-1:0] cfg_lat;
  input wire [CS_PER_CH-1:0] cfg_ck_div;
  input wire [CS_PER_CH*PAGE_LG_W-1:0] cfg_page_lg;
  input wire [CS_PER_CH*CS_MAX_W-1:0] cfg_cs_max;

  // TRAFFIC STOPS
  input wire sc_hold;
  input wire [CS_PER_CH-1:0] sc_block;
  output wire sc_idle;

  // READ BUFFER SPACE
  input wire [BUF_CNT_W-1:0] rb_free;
  output wire sc_rsv_valid;
  output wire [BUF_CNT_W-1:0] sc_rsv_words;

  // OPS TO THE SEQUENCER
  output wire sc_op_valid;
  input wire sq_op_ready;
  output wire [OP_KIND_W-1:0] sc_op_kind;
  output wire sc_op_chain;
  output wire sc_op_cs;
  output wire [TMPL_IDX_W-1:0] sc_op_tmpl;
  output wire [DEV_ADDR_W-1:0] sc_op_addr;
  output wire [LEN_W-1:0] sc_op_len;
  output wire [DEST_W-1:0] sc_op_dest;
  output wire [TAG_W-1:0] sc_op_tag;
  output wire sc_op_first;
  output wire sc_op_last;
  output wire [BUF_CNT_W-1:0] sc_op_rsv;
  output wire [STROBE_W-1:0] sc_op_strobe;  // codes of a pattern read
  output wire [DESKEW_BUS_W-1:0] sc_op_deskew;

  // SEQUENCER STATE
  input wire sq_burst_open;
  input wire sq_idle;

  // READ PIECE COMPLETIONS
  input wire rp_cpl_valid;
  input wire [CPL_W-1:0] rp_cpl_status;
  input wire [LEN_W+1-1:0] rp_cpl_bytes;

  // MAINTENANCE SLOT
  input wire mt_valid;
  output wire mt_ready;
  input wire [OP_KIND_W-1:0] mt_kind;
  input wire mt_cs;
  input wire [TMPL_IDX_W-1:0] mt_tmpl;
  input wire [DEV_ADDR_W-1:0] mt_addr;
  input wire [LEN_W-1:0] mt_len;
  input wire [DEST_W-1:0] mt_dest;
  input wire [STROBE_W-1:0] mt_strobe;
  input wire [DESKEW_BUS_W-1:0] mt_deskew;

  // ENTRY TABLE
  input wire sc_empty;
  input wire sc_run_q;
  input wire [QUEUE_DEPTH-1:0] sc_rd_rdy_q;
  input wire [QUEUE_DEPTH-1:0] sc_wr_rdy_q;
  input wire sc_wr_prio_q;
  input wire [QUEUE_DEPTH-1:0] sc_cs_q;
  input wire [QUEUE_DEPTH-1:0] sc_rewound_q;
  output reg [QUEUE_IDX_W-1:0] sc_pk_idx_q;
  input wire [POS_W-1:0] sc_pk_pos;
  input wire [CNT_W-1:0] sc_pk_rem;
  input wire [DEV_ADDR_W-1:0] sc_pk_addr;
  input wire [WRAP_LG_W-1:0] sc_pk_wlg;
  input wire sc_pk_dwrap;
  input wire sc_pk_failed;
  input wire sc_pk_write;
  input wire sc_pk_cs;
  input wire [SRC_W-1:0] sc_pk_src;
  input wire [TAG_W-1:0] sc_pk_tag;
  input wire sc_pk_started;
  output wire sc_issue;
  output wire sc_issue_leave;
  output reg [QUEUE_IDX_W-1:0] sc_op_idx_q;
  output reg [POS_W-1:0] sc_op_pos_next_q;
  output reg [CNT_W-1:0] sc_op_rem_next_q;
  output wire sc_cpl_done;
  output wire sc_cpl_rewind;
  output wire sc_cpl_fail;
  output wire [QUEUE_IDX_W-1:0] sc_cpl_idx;
  output wire [POS_W-1:0] sc_cpl_pos;
  output wire [CNT_W-1:0] sc_cpl_rem;

  integer i;
  integer ci;

  // ISSUE PIPELINE
  reg sc_burst_open_q;
  reg sc_mt_req_q;
  reg sc_hold_q;
  reg [CS_PER_CH-1:0] sc_block_q;
  reg sc_holdoff_q;
  reg sc_busy_q;
  reg sc_pk_v_q;
  reg sc_pk_chain_q;
  reg sc_f_v_q;
  reg [QUEUE_IDX_W-1:0] sc_f_idx_q;
  reg sc_f_chain_q;
  reg [POS_W-1:0] sc_f_pos_q;
  reg [CNT_W-1:0] sc_f_rem_q;
  reg [DEV_ADDR_W-1:0] sc_f_addr_q;
  reg [WRAP_LG_W-1:0] sc_f_wlg_q;
  reg sc_f_dwrap_q;
  reg sc_f_failed_q;
  reg sc_f_write_q;
  reg sc_f_cs_q;
  reg [SRC_W-1:0] sc_f_src_q;
  reg [TAG_W-1:0] sc_f_tag_q;
  reg sc_f_first_q;
  reg sc_f_rb_q;
  reg [PAGE_LG_W-1:0] sc_f_page_lg_q;
  reg [ROOM_W-1:0] sc_f_cs_room_q;
  reg sc_chain_ok_q;

  // OP REGISTER
  reg sc_op_v_q;
  reg sc_op_offered_q;
  reg sc_op_mt_q;
  reg sc_op_rdclass_q;  // read, skip or pattern: one completion follows
  reg [OP_KIND_W-1:0] sc_op_kind_q;
  reg sc_op_chain_q;
  reg sc_op_cs_q;
  reg [TMPL_IDX_W-1:0] sc_op_tmpl_q;
  reg [DEV_ADDR_W-1:0] sc_op_addr_q;
  reg [LEN_W-1:0] sc_op_len_q;
  reg [DEST_W-1:0] sc_op_dest_q;
  reg [TAG_W-1:0] sc_op_tag_q;
  reg sc_op_first_q;
  reg sc_op_last_q;
  reg [BUF_CNT_W-1:0] sc_op_rsv_q;
  reg [STROBE_W-1:0] sc_op_strobe_q;
  reg [DESKEW_BUS_W-1:0] sc_op_deskew_q;
  reg sc_op_write_q;
  reg sc_op_dwrap_q;
  reg [POS_W-1:0] sc_op_pos_q;
  reg [CNT_W-1:0] sc_op_rem_q;
  reg [CNT_W-1:0] sc_op_n_q;
  reg [DEV_ADDR_W-1:0] sc_op_addr_next_q;
  reg [ROOM_W-1:0] sc_op_room_next_q;

  // RUNNING BURST
  reg sc_bu_nochain_q;  // maintenance op or skip, or nothing issued since reset
  reg sc_bu_armed_q;  // the open burst is the one last handed over
  reg sc_bu_cs_q;
  reg sc_bu_write_q;
  reg sc_bu_dwrap_q;
  reg [DEV_ADDR_W-1:0] sc_bu_next_q;
  reg [ROOM_W-1:0] sc_bu_room_q;

  // COMPLETIONS
  reg sc_c_v_q;
  reg [CPL_W-1:0] sc_c_status_q;
  reg [CNT_W-1:0] sc_c_bytes_q;

  // PER-CS LIMITS
  reg [PER_W-1:0] sc_cs_per_q[0:CS_PER_CH-1];
  reg [PER_W-1:0] sc_cs_ovh_q[0:CS_PER_CH-1];
  reg [ROOM_W-1:0] sc_cs_room_q[0:CS_PER_CH-1];

  function [QUEUE_IDX_W-1:0] first_one;
    input [QUEUE_DEPTH-1:0] vec;
    integer k;
    begin
      first_one = {QUEUE_IDX_W{1'b0}};
      for (k = QUEUE_DEPTH - 1; k >= 0; k = k - 1) begin
        if (vec[k]) first_one = k[QUEUE_IDX_W-1:0];
      end
    end
  endfunction

  // COMPLETION FIFO
  // One record per read, skip or pattern op in issue order, popped by its completion.
  wire sc_op_fire = sc_op_valid & sq_op_ready;
  wire sc_cf_push = sc_op_fire & sc_op_rdclass_q;
  wire sc_cf_full;
  wire sc_cf_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CPL_FIFO_AW:0] sc_cf_count;  // used by the checker only
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CPL_INFO_W-1:0] sc_cf_head;
  wire [CPL_INFO_W-1:0] sc_cf_in = {
    ~sc_op_mt_q, sc_op_last_q, sc_op_idx_q, sc_op_pos_q, sc_op_rem_q, sc_op_n_q
  };

  els_fifo #(
      .DEPTH (CPL_FIFO_DEPTH),
      .ADDR_W(CPL_FIFO_AW),
      .DATA_W(CPL_INFO_W)
  ) u_cpl_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (sc_cf_push),
      .push_data(sc_cf_in),
      .full     (sc_cf_full),
      .pop      (sc_c_v_q),
      .pop_data (sc_cf_head),
      .empty    (sc_cf_empty),
      .count    (sc_cf_count)
  );

  wire sc_ch_entry = sc_cf_head[CPL_INFO_W-1];
  wire sc_ch_last = sc_cf_head[CPL_INFO_W-2];
  wire [QUEUE_IDX_W-1:0] sc_ch_idx = sc_cf_head[2*CNT_W+POS_W+:QUEUE_IDX_W];
  wire [POS_W-1:0] sc_ch_pos = sc_cf_head[2*CNT_W+:POS_W];
  wire [CNT_W-1:0] sc_ch_rem = sc_cf_head[CNT_W+:CNT_W];
  wire [CNT_W-1:0] sc_ch_n = sc_cf_head[0+:CNT_W];

  // COMPLETION DECODE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_c_v_q <= 1'b0;
      sc_c_status_q <= CPL_OK;
      sc_c_bytes_q <= CNT_ZERO;
    end else begin
      sc_c_v_q <= rp_cpl_valid;
      if (rp_cpl_valid) begin
        sc_c_status_q <= rp_cpl_status;
        sc_c_bytes_q  <= rp_cpl_bytes;
      end
    end
  end

  wire sc_c_entry = sc_c_v_q & sc_ch_entry;
  wire sc_c_short = (sc_c_status_q == CPL_CUT) & (sc_c_bytes_q < sc_ch_n);
  wire sc_c_timeout = (sc_c_status_q == CPL_TIMEOUT);
  wire sc_c_rewound = sc_rewound_q[sc_ch_idx];
  wire sc_c_rewind = sc_c_entry & sc_c_short & ~sc_c_rewound;
  wire sc_c_done = sc_c_entry & ~sc_c_short & sc_ch_last & ~sc_c_rewound;
  wire [POS_W-1:0] sc_c_pos = sc_ch_pos + {{(POS_W - CNT_W) {1'b0}}, sc_c_bytes_q};
  wire [CNT_W-1:0] sc_c_rem = sc_ch_rem - sc_c_bytes_q;

  // Drop any piece computed from state that this completion changes.
  wire sc_flush = sc_c_entry & (sc_c_short | sc_c_timeout);

  assign sc_cpl_done = sc_c_done;
  assign sc_cpl_rewind = sc_c_rewind;
  assign sc_cpl_fail = sc_c_entry & sc_c_timeout;
  assign sc_cpl_idx = sc_ch_idx;
  assign sc_cpl_pos = sc_c_pos;
  assign sc_cpl_rem = sc_c_rem;

  // ENTRY PROGRESS
  assign sc_issue = sc_op_fire & ~sc_op_mt_q;
  assign sc_issue_leave = sc_issue & sc_op_write_q & sc_op_last_q;

  // SEQUENCER AND STOP INPUTS
  // The hold and the blocks are taken through a flop like the burst state,
  // so they act one cycle after they rise.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_burst_open_q <= 1'b0;
      sc_mt_req_q <= 1'b0;
      sc_hold_q <= 1'b0;
      sc_block_q <= {CS_PER_CH{1'b0}};
    end else begin
      sc_burst_open_q <= sq_burst_open;
      sc_mt_req_q <= mt_valid;
      sc_hold_q <= sc_hold;
      sc_block_q <= sc_block;
    end
  end

  reg [QUEUE_DEPTH-1:0] sc_stopped;
  always @(*) begin
    for (ci = 0; ci < QUEUE_DEPTH; ci = ci + 1) begin
      sc_stopped[ci] = sc_hold_q | sc_block_q[sc_cs_q[ci]];
    end
  end

  // PER-CS BURST LIMIT
  // Data bytes a burst may carry: two per period left after the worst-case CA,
  // twice the latency count and the tail. A refused configuration still gets
  // one period, so the queue never stalls on it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < CS_PER_CH; i = i + 1) begin
        sc_cs_per_q[i]  <= {PER_W{1'b0}};
        sc_cs_ovh_q[i]  <= {PER_W{1'b0}};
        sc_cs_room_q[i] <= CS_MIN_ROOM;
      end
    end else begin
      for (i = 0; i < CS_PER_CH; i = i + 1) begin
        sc_cs_per_q[i] <= cfg_ck_div[i] ? {1'b0, cfg_cs_max[i*CS_MAX_W+2+:PER_W-1]}
                                        : cfg_cs_max[i*CS_MAX_W+1+:PER_W];
        sc_cs_ovh_q[i] <= CS_FIXED_PERIODS + {{(PER_W - LAT_W - 1) {1'b0}}, cfg_lat[i*LAT_W+:LAT_W], 1'b0};
        sc_cs_room_q[i] <= (sc_cs_per_q[i] > sc_cs_ovh_q[i]) ?
            {sc_cs_per_q[i] - sc_cs_ovh_q[i], 1'b0} : CS_MIN_ROOM;
      end
    end
  end

  // PICK
  // A burst that is open only takes a chained piece of its own direction.
  // Between bursts a maintenance request goes first, then reads unless
  // writes have priority. One piece at a time is in flight from pick to
  // issue, and the pick skips the cycle after an issue or rewind, so the
  // registered ready bits and the entry fields never lag the queue state.
  // Entries of a held or blocked CS are left out, and those behind them in
  // their direction wait with them.
  wire [QUEUE_DEPTH-1:0] sc_rd_go = sc_rd_rdy_q & ~sc_stopped;
  wire [QUEUE_DEPTH-1:0] sc_wr_go = sc_wr_rdy_q & ~sc_stopped;
  wire sc_has_rd = |sc_rd_go;
  wire sc_has_wr = |sc_wr_go;
  wire sc_mt_wait = mt_valid & ~sc_burst_open_q;
  wire sc_can_pick = ~sc_busy_q & ~sc_op_v_q & ~sc_holdoff_q & ~sc_mt_wait & ~sc_flush;
  wire sc_pick_chain = sc_burst_open_q;
  reg [QUEUE_DEPTH-1:0] sc_pick_vec;
  always @(*) begin
    if (sc_burst_open_q) begin
      sc_pick_vec = (sc_bu_nochain_q | ~sc_bu_armed_q) ? NONE : sc_bu_write_q ? sc_wr_go : sc_rd_go;
    end else if (sc_has_wr && (sc_wr_prio_q || !sc_has_rd)) begin
      sc_pick_vec = sc_wr_go;
    end else begin
      sc_pick_vec = sc_rd_go;
    end
  end
  wire sc_pick = sc_can_pick & (|sc_pick_vec);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_pk_v_q <= 1'b0;
      sc_pk_idx_q <= {QUEUE_IDX_W{1'b0}};
      sc_pk_chain_q <= 1'b0;
    end else begin
      sc_pk_v_q <= sc_pick;
      if (sc_pick) begin
        sc_pk_idx_q   <= first_one(sc_pick_vec);
        sc_pk_chain_q <= sc_pick_chain;
      end
    end
  end

  // FETCH
  wire sc_pk_stop = sc_hold_q | sc_block_q[sc_pk_cs];
  wire sc_fetch = sc_pk_v_q & ~sc_flush & ~(sc_mt_wait & ~sc_pk_chain_q) & ~sc_pk_stop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_f_v_q <= 1'b0;
      sc_f_idx_q <= {QUEUE_IDX_W{1'b0}};
      sc_f_chain_q <= 1'b0;
      sc_f_pos_q <= {POS_W{1'b0}};
      sc_f_rem_q <= CNT_ZERO;
      sc_f_addr_q <= {DEV_ADDR_W{1'b0}};
      sc_f_wlg_q <= {WRAP_LG_W{1'b0}};
      sc_f_dwrap_q <= 1'b0;
      sc_f_failed_q <= 1'b0;
      sc_f_write_q <= 1'b0;
      sc_f_cs_q <= 1'b0;
      sc_f_src_q <= {SRC_W{1'b0}};
      sc_f_tag_q <= {TAG_W{1'b0}};
      sc_f_first_q <= 1'b0;
      sc_f_rb_q <= 1'b0;
      sc_f_page_lg_q <= {PAGE_LG_W{1'b0}};
      sc_f_cs_room_q <= {ROOM_W{1'b0}};
    end else begin
      sc_f_v_q <= sc_fetch;
      if (sc_pk_v_q) begin
        sc_f_idx_q <= sc_pk_idx_q;
        sc_f_chain_q <= sc_pk_chain_q;
        sc_f_pos_q <= sc_pk_pos;
        sc_f_rem_q <= sc_pk_rem;
        sc_f_addr_q <= sc_pk_addr;
        sc_f_wlg_q <= sc_pk_wlg;
        sc_f_dwrap_q <= sc_pk_dwrap;
        sc_f_failed_q <= sc_pk_failed;
        sc_f_write_q <= sc_pk_write;
        sc_f_cs_q <= sc_pk_cs;
        sc_f_src_q <= sc_pk_src;
        sc_f_tag_q <= sc_pk_tag;
        sc_f_first_q <= ~sc_pk_started;
        sc_f_rb_q <= ~sc_pk_write & (sc_pk_src == SRC_SYS);
        sc_f_page_lg_q <= cfg_page_lg[sc_pk_cs*PAGE_LG_W+:PAGE_LG_W];
        sc_f_cs_room_q <= sc_cs_room_q[sc_pk_cs];
      end
    end
  end

  // CHAIN CONDITIONS
  // Join on an even byte only, and never into or out of a wrap command. The
  // dependency row is already empty, since only ready entries are picked.
  // A join on a page boundary would carry the burst into the next page.
  localparam integer PAGE_OFF_W = 16;
  wire [PAGE_OFF_W-1:0] sc_f_page_mask = ({{(PAGE_OFF_W - 1) {1'b0}}, 1'b1} << sc_f_page_lg_q) - 1'b1;
  wire sc_f_page_start = ~|(sc_f_addr_q[PAGE_OFF_W-1:0] & sc_f_page_mask);
  wire sc_chain_ok_d = ~sc_bu_nochain_q & (sc_f_cs_q == sc_bu_cs_q) &
                       (sc_f_write_q == sc_bu_write_q) & ~sc_f_dwrap_q & ~sc_bu_dwrap_q &
                       ~sc_f_failed_q & (sc_f_addr_q == sc_bu_next_q) & ~sc_bu_next_q[0] &
                       ~sc_f_page_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_chain_ok_q <= 1'b0;
    end else if (sc_f_v_q) begin
      sc_chain_ok_q <= sc_chain_ok_d;
    end
  end

  // SPLIT
  wire sc_sl_done;
  wire [CNT_W-1:0] sc_sl_n;
  wire [LEN_W-1:0] sc_sl_len;
  wire [BUF_CNT_W-1:0] sc_sl_words;
  wire sc_sl_last;
  wire [POS_W-1:0] sc_sl_pos_next;
  wire [CNT_W-1:0] sc_sl_rem_next;
  wire [DEV_ADDR_W-1:0] sc_sl_addr_next;
  wire [ROOM_W-1:0] sc_sl_room_next;

  els_split u_split (
      .clk         (clk),
      .rst_n       (rst_n),
      .sl_start    (sc_f_v_q),
      .sl_flush    (sc_flush),
      .sl_pos      (sc_f_pos_q),
      .sl_rem      (sc_f_rem_q),
      .sl_addr     (sc_f_addr_q),
      .sl_wrap_lg  (sc_f_wlg_q),
      .sl_dev_wrap (sc_f_dwrap_q),
      .sl_rb_apply (sc_f_rb_q),
      .sl_chain    (sc_f_chain_q),
      .sl_page_lg  (sc_f_page_lg_q),
      .sl_cs_room  (sc_f_cs_room_q),
      .sl_bu_room  (sc_bu_room_q),
      .rb_free     (rb_free),
      .sl_done     (sc_sl_done),
      .sl_n        (sc_sl_n),
      .sl_len      (sc_sl_len),
      .sl_words    (sc_sl_words),
      .sl_last     (sc_sl_last),
      .sl_pos_next (sc_sl_pos_next),
      .sl_rem_next (sc_sl_rem_next),
      .sl_addr_next(sc_sl_addr_next),
      .sl_room_next(sc_sl_room_next)
  );

  // OP LOAD
  wire sc_f_stop = sc_hold_q | sc_block_q[sc_f_cs_q];
  wire sc_load = sc_sl_done & ~sc_flush & (sc_sl_n != CNT_ZERO) & (~sc_f_chain_q | sc_chain_ok_q) &
                 ~sc_f_stop;
  wire sc_mt_fire = mt_valid & mt_ready;
  wire [OP_KIND_W-1:0] sc_load_kind = sc_f_failed_q ? OP_SKIP : sc_f_write_q ? OP_WR : OP_RD;
  wire [TMPL_IDX_W-1:0] sc_load_tmpl = sc_f_dwrap_q ? (sc_f_write_q ? TMPL_WRAP_WR : TMPL_WRAP_RD)
                                                     : (sc_f_write_q ? TMPL_WR : TMPL_RD);
  wire [DEST_W-1:0] sc_load_dest = sc_f_write_q ? DEST_NONE :
                                   (sc_f_src_q == SRC_SYS) ? DEST_RBUF : DEST_XIP;
  wire sc_mt_rdclass = (mt_kind == OP_PAT) | (mt_kind == OP_RD) | (mt_kind == OP_SKIP);

  assign mt_ready = sc_run_q & ~sc_burst_open_q & ~sc_op_v_q & ~sc_busy_q & ~sc_cf_full;

  // OP DROP
  // A chained op goes when its burst closes. A traffic op not yet offered
  // makes way for a chain candidate, a maintenance request or a rewind.
  // Either kind goes when a hold or a block stops its CS. An unchained op
  // already offered stays, because the handshake does not allow it back.
  wire sc_op_stop = sc_hold_q | sc_block_q[sc_op_cs_q];
  wire sc_op_drop = sc_op_v_q & ~sc_op_mt_q &
      (sc_op_chain_q ? (~sc_burst_open_q | sc_flush | sc_op_stop) :
                       (~sc_op_offered_q & (sc_burst_open_q | sc_flush | sc_mt_req_q | sc_op_stop)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_busy_q <= 1'b0;
      sc_holdoff_q <= 1'b0;
      sc_op_v_q <= 1'b0;
      sc_op_offered_q <= 1'b0;
      sc_op_mt_q <= 1'b0;
      sc_op_rdclass_q <= 1'b0;
      sc_op_idx_q <= {QUEUE_IDX_W{1'b0}};
      sc_op_kind_q <= OP_RD;
      sc_op_chain_q <= 1'b0;
      sc_op_cs_q <= 1'b0;
      sc_op_tmpl_q <= TMPL_RD;
      sc_op_addr_q <= {DEV_ADDR_W{1'b0}};
      sc_op_len_q <= {LEN_W{1'b0}};
      sc_op_dest_q <= DEST_NONE;
      sc_op_tag_q <= {TAG_W{1'b0}};
      sc_op_first_q <= 1'b0;
      sc_op_last_q <= 1'b0;
      sc_op_rsv_q <= {BUF_CNT_W{1'b0}};
      sc_op_strobe_q <= {STROBE_W{1'b0}};
      sc_op_deskew_q <= {DESKEW_BUS_W{1'b0}};
      sc_op_write_q <= 1'b0;
      sc_op_dwrap_q <= 1'b0;
      sc_op_pos_q <= {POS_W{1'b0}};
      sc_op_rem_q <= CNT_ZERO;
      sc_op_n_q <= CNT_ZERO;
      sc_op_pos_next_q <= {POS_W{1'b0}};
      sc_op_rem_next_q <= CNT_ZERO;
      sc_op_addr_next_q <= {DEV_ADDR_W{1'b0}};
      sc_op_room_next_q <= {ROOM_W{1'b0}};
    end else begin
      if (sc_pick) begin
        sc_busy_q <= 1'b1;
      end else if (sc_sl_done || sc_flush || (sc_pk_v_q && !sc_fetch)) begin
        sc_busy_q <= 1'b0;
      end
      sc_holdoff_q <= sc_op_fire | sc_flush | sc_op_drop;
      if (sc_op_fire || sc_op_drop) begin
        sc_op_v_q <= 1'b0;
        sc_op_offered_q <= 1'b0;
      end else if (sc_op_valid) begin
        sc_op_offered_q <= 1'b1;
      end

      if (sc_mt_fire) begin
        sc_op_v_q <= 1'b1;
        sc_op_offered_q <= 1'b0;
        sc_op_mt_q <= 1'b1;
        sc_op_rdclass_q <= sc_mt_rdclass;
        sc_op_kind_q <= mt_kind;
        sc_op_chain_q <= 1'b0;
        sc_op_cs_q <= mt_cs;
        sc_op_tmpl_q <= mt_tmpl;
        sc_op_addr_q <= mt_addr;
        sc_op_len_q <= mt_len;
        sc_op_dest_q <= mt_dest;
        sc_op_tag_q <= {TAG_W{1'b0}};
        sc_op_first_q <= 1'b1;
        sc_op_last_q <= 1'b1;
        sc_op_rsv_q <= {BUF_CNT_W{1'b0}};
        sc_op_strobe_q <= mt_strobe;
        sc_op_deskew_q <= mt_deskew;
        sc_op_write_q <= 1'b0;
        sc_op_dwrap_q <= 1'b0;
      end else if (sc_load) begin
        sc_op_v_q <= 1'b1;
        sc_op_offered_q <= 1'b0;
        sc_op_mt_q <= 1'b0;
        sc_op_rdclass_q <= ~sc_f_write_q;
        sc_op_idx_q <= sc_f_idx_q;
        sc_op_kind_q <= sc_load_kind;
        sc_op_chain_q <= sc_f_chain_q;
        sc_op_cs_q <= sc_f_cs_q;
        sc_op_tmpl_q <= sc_load_tmpl;
        sc_op_addr_q <= sc_f_addr_q;
        sc_op_len_q <= sc_sl_len;
        sc_op_dest_q <= sc_load_dest;
        sc_op_tag_q <= sc_f_tag_q;
        sc_op_first_q <= sc_f_first_q;
        sc_op_last_q <= sc_sl_last;
        sc_op_rsv_q <= sc_f_rb_q ? sc_sl_words : {BUF_CNT_W{1'b0}};
        sc_op_write_q <= sc_f_write_q;
        sc_op_dwrap_q <= sc_f_dwrap_q;
        sc_op_pos_q <= sc_f_pos_q;
        sc_op_rem_q <= sc_f_rem_q;
        sc_op_n_q <= sc_sl_n;
        sc_op_pos_next_q <= sc_sl_pos_next;
        sc_op_rem_next_q <= sc_sl_rem_next;
        sc_op_addr_next_q <= sc_sl_addr_next;
        sc_op_room_next_q <= sc_sl_room_next;
      end
    end
  end

  // OFFER
  // An unchained read waits until every earlier read piece has completed, so
  // a cut piece is always resumed before any later read starts. Once shown,
  // an unchained op stays offered until taken, also when a sequencer that took
  // the previous op early opens that burst in the meantime.
  wire sc_offer_chain = sc_burst_open_q & (sc_op_write_q | ~sc_cf_full);
  wire sc_offer_plain = (sc_op_offered_q | ~sc_burst_open_q) &
                        (~sc_op_rdclass_q | sc_op_mt_q | sc_cf_empty);
  assign sc_op_valid = sc_op_v_q & ~sc_op_drop & (sc_op_chain_q ? sc_offer_chain : sc_offer_plain);

  // RUNNING BURST
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_bu_nochain_q <= 1'b1;
      sc_bu_cs_q <= 1'b0;
      sc_bu_write_q <= 1'b0;
      sc_bu_dwrap_q <= 1'b0;
      sc_bu_next_q <= {DEV_ADDR_W{1'b0}};
      sc_bu_room_q <= {ROOM_W{1'b0}};
    end else if (sc_op_fire) begin
      sc_bu_nochain_q <= sc_op_mt_q | (sc_op_kind_q == OP_SKIP);
      sc_bu_cs_q <= sc_op_cs_q;
      sc_bu_write_q <= sc_op_write_q;
      sc_bu_dwrap_q <= sc_op_dwrap_q;
      sc_bu_next_q <= sc_op_addr_next_q;
      sc_bu_room_q <= sc_op_room_next_q;
    end
  end

  // An unchained op taken while the sequencer still shows a burst open runs
  // after that burst. Chaining waits until the open burst has been seen to
  // close, so a chained piece never joins a burst older than the last op.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_bu_armed_q <= 1'b1;
    end else if (sc_op_fire && !sc_op_chain_q) begin
      sc_bu_armed_q <= ~sc_burst_open_q;
    end else if (!sc_burst_open_q) begin
      sc_bu_armed_q <= 1'b1;
    end
  end

  // OUTPUTS
  assign sc_op_kind = sc_op_kind_q;
  assign sc_op_chain = sc_op_chain_q;
  assign sc_op_cs = sc_op_cs_q;
  assign sc_op_tmpl = sc_op_tmpl_q;
  assign sc_op_addr = sc_op_addr_q;
  assign sc_op_len = sc_op_len_q;
  assign sc_op_dest = sc_op_dest_q;
  assign sc_op_tag = sc_op_tag_q;
  assign sc_op_first = sc_op_first_q;
  assign sc_op_last = sc_op_last_q;
  assign sc_op_rsv = sc_op_rsv_q;
  assign sc_op_strobe = sc_op_strobe_q;
  assign sc_op_deskew = sc_op_deskew_q;
  assign sc_rsv_valid = sc_op_fire & (sc_op_rsv_q != {BUF_CNT_W{1'b0}});
  assign sc_rsv_words = sc_op_rsv_q;
  assign sc_idle = sc_empty & ~sc_op_v_q & ~sc_busy_q & ~sc_pk_v_q & sc_cf_empty & ~sc_c_v_q & sq_idle;

endmodule
