// Channel scheduler: eight-entry queue, hazards, read priority, chaining and maintenance slots.
module els_sched (
    clk,
    rst_n,
    cfg_lat,
    cfg_wrap_mode,
    cfg_wrap_lg,
    cfg_ck_div,
    cfg_page_lg,
    cfg_cs_max,
    cfg_strobe,
    cfg_deskew,
    cfg_wr_age,
    cfg_wr_wmark,
    enq_valid,
    enq_ready,
    enq_write,
    enq_src,
    enq_tag,
    enq_cs,
    enq_addr,
    enq_len,
    enq_wrap_lg,
    sc_free,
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
    mt_deskew
);

  `include "els_defs.vh"

  input wire clk;
  input wire rst_n;

  // CONFIGURATION OF THE TWO CS
  input wire [CS_PER_CH*LAT_W-1:0] cfg_lat;
  input wire [CS_PER_CH-1:0] cfg_wrap_mode;
  input wire [CS_PER_CH*WRAP_LG_W-1:0] cfg_wrap_lg;
  input wire [CS_PER_CH-1:0] cfg_ck_div;
  input wire [CS_PER_CH*PAGE_LG_W-1:0] cfg_page_lg;
  input wire [CS_PER_CH*CS_MAX_W-1:0] cfg_cs_max;
  input wire [CS_PER_CH*STROBE_W-1:0] cfg_strobe;
  input wire [CS_PER_CH*DESKEW_BUS_W-1:0] cfg_deskew;
  input wire [AGE_W-1:0] cfg_wr_age;
  input wire [QUEUE_CNT_W-1:0] cfg_wr_wmark;

  // QUEUE ENTRIES FROM THE DECODER
  input wire enq_valid;
  output wire enq_ready;
  input wire enq_write;
  input wire [SRC_W-1:0] enq_src;
  input wire [TAG_W-1:0] enq_tag;
  input wire enq_cs;
  input wire [DEV_ADDR_W-1:0] enq_addr;
  input wire [LEN_W-1:0] enq_len;
  input wire [WRAP_LG_W-1:0] enq_wrap_lg;
  output wire [QUEUE_CNT_W-1:0] sc_free;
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
  output wire [STROBE_W-1:0] sc_op_strobe;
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

  localparam integer POS_W = DEV_ADDR_W + 1;  // unrolled position, a wrap runs past its container
  localparam integer CNT_W = LEN_W + 1;  // 0 to 2048 bytes
  localparam integer ROOM_W = CS_MAX_W;  // data bytes left in a burst
  localparam integer PER_W = CS_MAX_W - 1;
  localparam integer AGE_CNT_W = AGE_W + 1;
  localparam integer CPL_INFO_W = 1 + 1 + QUEUE_IDX_W + POS_W + CNT_W + CNT_W;
  localparam integer CPL_FIFO_AW = 3;
  localparam integer CPL_FIFO_DEPTH = 8;
  localparam [QUEUE_DEPTH-1:0] NONE = {QUEUE_DEPTH{1'b0}};
  localparam [CNT_W-1:0] CNT_ZERO = {CNT_W{1'b0}};
  localparam integer CS_FIXED_INT = CA_PERIODS_MAX + TAIL_PERIODS;
  localparam [PER_W-1:0] CS_FIXED_PERIODS = CS_FIXED_INT[PER_W-1:0];
  localparam [ROOM_W-1:0] CS_MIN_ROOM = 2;

  integer i;
  integer j;
  integer ci;
  integer cj;

  // ENTRY STATE
  reg [QUEUE_DEPTH-1:0] sc_alloc_q;  // slot taken, entry written or on its way in
  reg [QUEUE_DEPTH-1:0] sc_valid_q;
  reg [QUEUE_DEPTH-1:0] sc_write_q;
  reg [QUEUE_DEPTH-1:0] sc_cs_q;
  reg [QUEUE_DEPTH-1:0] sc_dwrap_q;  // runs as device wrap commands
  reg [QUEUE_DEPTH-1:0] sc_started_q;
  reg [QUEUE_DEPTH-1:0] sc_failed_q;  // RWDS timeout seen, rest goes out as skips
  reg [QUEUE_DEPTH-1:0] sc_rewound_q;  // cut this burst, later completions ignored
  reg [QUEUE_DEPTH-1:0] sc_promo_q;
  reg [SRC_W-1:0] sc_src_q[0:QUEUE_DEPTH-1];
  reg [TAG_W-1:0] sc_tag_q[0:QUEUE_DEPTH-1];
  reg [WRAP_LG_W-1:0] sc_wlg_q[0:QUEUE_DEPTH-1];
  reg [POS_W-1:0] sc_pos_q[0:QUEUE_DEPTH-1];
  reg [CNT_W-1:0] sc_rem_q[0:QUEUE_DEPTH-1];
  reg [DEV_ADDR_W-1:0] sc_lo_q[0:QUEUE_DEPTH-1];
  reg [DEV_ADDR_W-1:0] sc_hi_q[0:QUEUE_DEPTH-1];
  reg [AGE_CNT_W-1:0] sc_age_q[0:QUEUE_DEPTH-1];  // write wait in units of 16 cycles
  reg [QUEUE_DEPTH-1:0] sc_older_q[0:QUEUE_DEPTH-1];  // row i: entries older than i
  reg [QUEUE_DEPTH-1:0] sc_dep_q[0:QUEUE_DEPTH-1];  // row i: entries that i waits for

  // ENQUEUE PIPELINE
  reg sc_run_q;
  reg sc_e1_v_q;
  reg [QUEUE_IDX_W-1:0] sc_e1_idx_q;
  reg sc_e1_write_q;
  reg [SRC_W-1:0] sc_e1_src_q;
  reg [TAG_W-1:0] sc_e1_tag_q;
  reg sc_e1_cs_q;
  reg [DEV_ADDR_W-1:0] sc_e1_addr_q;
  reg [LEN_W-1:0] sc_e1_len_q;
  reg [WRAP_LG_W-1:0] sc_e1_wlg_q;
  reg sc_e2_v_q;
  reg [QUEUE_IDX_W-1:0] sc_e2_idx_q;
  reg sc_e2_write_q;
  reg [SRC_W-1:0] sc_e2_src_q;
  reg [TAG_W-1:0] sc_e2_tag_q;
  reg sc_e2_cs_q;
  reg [DEV_ADDR_W-1:0] sc_e2_addr_q;
  reg [CNT_W-1:0] sc_e2_cnt_q;
  reg [WRAP_LG_W-1:0] sc_e2_wlg_q;
  reg sc_e2_dwrap_q;
  reg [DEV_ADDR_W-1:0] sc_e2_lo_q;
  reg [DEV_ADDR_W-1:0] sc_e2_hi_q;

  // ISSUE PIPELINE
  reg [QUEUE_DEPTH-1:0] sc_rd_rdy_q;
  reg [QUEUE_DEPTH-1:0] sc_wr_rdy_q;
  reg sc_wr_prio_q;
  reg sc_burst_open_q;
  reg sc_mt_req_q;
  reg sc_holdoff_q;
  reg sc_busy_q;
  reg sc_pk_v_q;
  reg [QUEUE_IDX_W-1:0] sc_pk_idx_q;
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
  reg [QUEUE_IDX_W-1:0] sc_op_idx_q;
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
  reg [POS_W-1:0] sc_op_pos_next_q;
  reg [CNT_W-1:0] sc_op_rem_next_q;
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
  reg [3:0] sc_tick_q;

  // HELPERS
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

  function [QUEUE_CNT_W-1:0] ones;
    input [QUEUE_DEPTH-1:0] vec;
    integer k;
    begin
      ones = {QUEUE_CNT_W{1'b0}};
      for (k = 0; k < QUEUE_DEPTH; k = k + 1) begin
        ones = ones + {{(QUEUE_CNT_W - 1) {1'b0}}, vec[k]};
      end
    end
  endfunction

  // Compare instead of shift, so an unknown index with enable low stays zero.
  function [QUEUE_DEPTH-1:0] onehot;
    input en;
    input [QUEUE_IDX_W-1:0] idx;
    integer k;
    begin
      for (k = 0; k < QUEUE_DEPTH; k = k + 1) begin
        onehot[k] = en & (idx == k[QUEUE_IDX_W-1:0]);
      end
    end
  endfunction

  function [DEV_ADDR_W-1:0] wrap_mask;
    input [WRAP_LG_W-1:0] lg;
    begin
      wrap_mask = ({{(DEV_ADDR_W - 1) {1'b0}}, 1'b1} << lg) - 1'b1;
    end
  endfunction

  // OUT OF RESET
  // Neither port takes a request while reset is asserted.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_run_q <= 1'b0;
    end else begin
      sc_run_q <= 1'b1;
    end
  end

  // ENQUEUE STAGE 1, SLOT
  wire sc_enq_fire = enq_valid & enq_ready;
  wire [QUEUE_IDX_W-1:0] sc_free_idx = first_one(~sc_alloc_q);

  assign enq_ready = sc_run_q & ~&sc_alloc_q;
  assign sc_free   = ones(~sc_alloc_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_e1_v_q <= 1'b0;
      sc_e1_idx_q <= {QUEUE_IDX_W{1'b0}};
      sc_e1_write_q <= 1'b0;
      sc_e1_src_q <= {SRC_W{1'b0}};
      sc_e1_tag_q <= {TAG_W{1'b0}};
      sc_e1_cs_q <= 1'b0;
      sc_e1_addr_q <= {DEV_ADDR_W{1'b0}};
      sc_e1_len_q <= {LEN_W{1'b0}};
      sc_e1_wlg_q <= {WRAP_LG_W{1'b0}};
    end else begin
      sc_e1_v_q <= sc_enq_fire;
      if (sc_enq_fire) begin
        sc_e1_idx_q <= sc_free_idx;
        sc_e1_write_q <= enq_write;
        sc_e1_src_q <= enq_src;
        sc_e1_tag_q <= enq_tag;
        sc_e1_cs_q <= enq_cs;
        sc_e1_addr_q <= enq_addr;
        sc_e1_len_q <= enq_len;
        sc_e1_wlg_q <= enq_wrap_lg;
      end
    end
  end

  // ENQUEUE STAGE 2, RANGE AND COMMAND KIND
  wire [DEV_ADDR_W-1:0] sc_e1_mask = wrap_mask(sc_e1_wlg_q);
  wire sc_e1_wrap = (sc_e1_wlg_q != {WRAP_LG_W{1'b0}});
  wire [DEV_ADDR_W-1:0] sc_e1_lo = sc_e1_addr_q & ~sc_e1_mask;
  wire [DEV_ADDR_W-1:0] sc_e1_end = sc_e1_addr_q + {{(DEV_ADDR_W - LEN_W) {1'b0}}, sc_e1_len_q};
  wire sc_e1_dwrap = sc_e1_wrap & cfg_wrap_mode[sc_e1_cs_q] &
                     (cfg_wrap_lg[sc_e1_cs_q*WRAP_LG_W+:WRAP_LG_W] == sc_e1_wlg_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_e2_v_q <= 1'b0;
      sc_e2_idx_q <= {QUEUE_IDX_W{1'b0}};
      sc_e2_write_q <= 1'b0;
      sc_e2_src_q <= {SRC_W{1'b0}};
      sc_e2_tag_q <= {TAG_W{1'b0}};
      sc_e2_cs_q <= 1'b0;
      sc_e2_addr_q <= {DEV_ADDR_W{1'b0}};
      sc_e2_cnt_q <= CNT_ZERO;
      sc_e2_wlg_q <= {WRAP_LG_W{1'b0}};
      sc_e2_dwrap_q <= 1'b0;
      sc_e2_lo_q <= {DEV_ADDR_W{1'b0}};
      sc_e2_hi_q <= {DEV_ADDR_W{1'b0}};
    end else begin
      sc_e2_v_q <= sc_e1_v_q;
      if (sc_e1_v_q) begin
        sc_e2_idx_q <= sc_e1_idx_q;
        sc_e2_write_q <= sc_e1_write_q;
        sc_e2_src_q <= sc_e1_src_q;
        sc_e2_tag_q <= sc_e1_tag_q;
        sc_e2_cs_q <= sc_e1_cs_q;
        sc_e2_addr_q <= sc_e1_addr_q;
        sc_e2_cnt_q <= {1'b0, sc_e1_len_q} + 1'b1;
        sc_e2_wlg_q <= sc_e1_wlg_q;
        sc_e2_dwrap_q <= sc_e1_dwrap;
        sc_e2_lo_q <= sc_e1_wrap ? sc_e1_lo : sc_e1_addr_q;
        sc_e2_hi_q <= sc_e1_wrap ? (sc_e1_lo | sc_e1_mask) : sc_e1_end;
      end
    end
  end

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

  // LEAVING ENTRIES
  wire sc_issue_leave = sc_op_fire & ~sc_op_mt_q & sc_op_write_q & sc_op_last_q;
  wire [QUEUE_DEPTH-1:0] sc_leave_issue = onehot(sc_issue_leave, sc_op_idx_q);
  wire [QUEUE_DEPTH-1:0] sc_leave_cpl = onehot(sc_c_done, sc_ch_idx);
  wire [QUEUE_DEPTH-1:0] sc_leave = sc_leave_issue | sc_leave_cpl;
  wire [QUEUE_DEPTH-1:0] sc_e2_onehot = onehot(sc_e2_v_q, sc_e2_idx_q);
  wire [QUEUE_DEPTH-1:0] sc_e1_onehot = onehot(sc_enq_fire, sc_free_idx);

  // HAZARDS AGAINST QUEUED ENTRIES
  // A read waits for every older overlapping write, a write for every older
  // overlapping read, so a dependency always points at an older entry.
  reg [QUEUE_DEPTH-1:0] sc_e2_dep;
  always @(*) begin
    for (cj = 0; cj < QUEUE_DEPTH; cj = cj + 1) begin
      sc_e2_dep[cj] = sc_valid_q[cj] & ~sc_leave[cj] & (sc_cs_q[cj] == sc_e2_cs_q) &
                     (sc_write_q[cj] != sc_e2_write_q) &
                     (sc_lo_q[cj] <= sc_e2_hi_q) & (sc_e2_lo_q <= sc_hi_q[cj]);
    end
  end

  // ENTRY UPDATE
  wire sc_issue = sc_op_fire & ~sc_op_mt_q;
  wire sc_tick = (sc_tick_q == 4'hf);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_alloc_q <= NONE;
      sc_valid_q <= NONE;
      sc_write_q <= NONE;
      sc_cs_q <= NONE;
      sc_dwrap_q <= NONE;
      sc_started_q <= NONE;
      sc_failed_q <= NONE;
      sc_rewound_q <= NONE;
      sc_promo_q <= NONE;
      sc_tick_q <= 4'd0;
      for (i = 0; i < QUEUE_DEPTH; i = i + 1) begin
        sc_src_q[i] <= {SRC_W{1'b0}};
        sc_tag_q[i] <= {TAG_W{1'b0}};
        sc_wlg_q[i] <= {WRAP_LG_W{1'b0}};
        sc_pos_q[i] <= {POS_W{1'b0}};
        sc_rem_q[i] <= CNT_ZERO;
        sc_lo_q[i] <= {DEV_ADDR_W{1'b0}};
        sc_hi_q[i] <= {DEV_ADDR_W{1'b0}};
        sc_age_q[i] <= {AGE_CNT_W{1'b0}};
        sc_older_q[i] <= NONE;
        sc_dep_q[i] <= NONE;
      end
    end else begin
      sc_tick_q  <= sc_tick_q + 1'b1;
      sc_alloc_q <= (sc_alloc_q | sc_e1_onehot) & ~sc_leave;
      sc_valid_q <= (sc_valid_q | sc_e2_onehot) & ~sc_leave;

      for (i = 0; i < QUEUE_DEPTH; i = i + 1) begin
        // dependencies and age order
        for (j = 0; j < QUEUE_DEPTH; j = j + 1) begin
          if (sc_leave[j] || sc_e2_onehot[j]) begin
            sc_dep_q[i][j]   <= 1'b0;
            sc_older_q[i][j] <= 1'b0;
          end
        end
        if (sc_e2_onehot[i]) begin
          sc_dep_q[i]   <= sc_e2_dep;
          sc_older_q[i] <= sc_valid_q & ~sc_leave;
        end

        // write age
        if (sc_e2_onehot[i]) begin
          sc_age_q[i] <= {AGE_CNT_W{1'b0}};
        end else if (sc_tick && sc_valid_q[i] && sc_write_q[i] && !(&sc_age_q[i])) begin
          sc_age_q[i] <= sc_age_q[i] + 1'b1;
        end

        // new entry
        if (sc_e2_onehot[i]) begin
          sc_write_q[i] <= sc_e2_write_q;
          sc_cs_q[i] <= sc_e2_cs_q;
          sc_dwrap_q[i] <= sc_e2_dwrap_q;
          sc_started_q[i] <= 1'b0;
          sc_failed_q[i] <= 1'b0;
          sc_rewound_q[i] <= 1'b0;
          sc_promo_q[i] <= 1'b0;
          sc_src_q[i] <= sc_e2_src_q;
          sc_tag_q[i] <= sc_e2_tag_q;
          sc_wlg_q[i] <= sc_e2_wlg_q;
          sc_pos_q[i] <= {1'b0, sc_e2_addr_q};
          sc_rem_q[i] <= sc_e2_cnt_q;
          sc_lo_q[i] <= sc_e2_lo_q;
          sc_hi_q[i] <= sc_e2_hi_q;
        end else begin
          if (sc_e2_v_q && !sc_e2_write_q && sc_e2_dep[i]) begin
            sc_promo_q[i] <= 1'b1;
          end

          // progress at issue, rewind at a short completion
          if (sc_c_rewind && (sc_ch_idx == i[QUEUE_IDX_W-1:0])) begin
            sc_pos_q[i] <= sc_c_pos;
            sc_rem_q[i] <= sc_c_rem;
            sc_rewound_q[i] <= 1'b1;
          end else if (sc_issue && (sc_op_idx_q == i[QUEUE_IDX_W-1:0])) begin
            sc_pos_q[i] <= sc_op_pos_next_q;
            sc_rem_q[i] <= sc_op_rem_next_q;
            sc_started_q[i] <= 1'b1;
            sc_rewound_q[i] <= 1'b0;
          end
          if (sc_c_entry && sc_c_timeout && (sc_ch_idx == i[QUEUE_IDX_W-1:0])) begin
            sc_failed_q[i] <= 1'b1;
          end
        end
      end
    end
  end

  // READY BITS
  // Only the oldest pending read and the oldest pending write can be ready.
  reg [QUEUE_DEPTH-1:0] sc_pend;
  reg [QUEUE_DEPTH-1:0] sc_rd_head;
  reg [QUEUE_DEPTH-1:0] sc_wr_head;
  reg [QUEUE_DEPTH-1:0] sc_dep_clear;
  reg [  AGE_CNT_W-1:0] sc_head_age;
  always @(*) begin
    sc_head_age = {AGE_CNT_W{1'b0}};
    for (ci = 0; ci < QUEUE_DEPTH; ci = ci + 1) begin
      sc_pend[ci] = sc_valid_q[ci] & (sc_rem_q[ci] != CNT_ZERO);
    end
    for (ci = 0; ci < QUEUE_DEPTH; ci = ci + 1) begin
      sc_rd_head[ci] = sc_pend[ci] & ~sc_write_q[ci] & ~|(sc_older_q[ci] & sc_pend & ~sc_write_q);
      sc_wr_head[ci] = sc_pend[ci] & sc_write_q[ci] & ~|(sc_older_q[ci] & sc_pend & sc_write_q);
      sc_dep_clear[ci] = ~|(sc_dep_q[ci] & sc_valid_q);
      sc_head_age = sc_head_age | (sc_wr_head[ci] ? sc_age_q[ci] : {AGE_CNT_W{1'b0}});
    end
  end

  wire [QUEUE_CNT_W-1:0] sc_wr_count = ones(sc_pend & sc_write_q);
  wire sc_wmark_hit = (cfg_wr_wmark != {QUEUE_CNT_W{1'b0}}) & (sc_wr_count >= cfg_wr_wmark);
  wire sc_age_hit = (|sc_wr_head) & (sc_head_age > {1'b0, cfg_wr_age});
  wire sc_promo_hit = |(sc_pend & sc_write_q & sc_promo_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_rd_rdy_q <= NONE;
      sc_wr_rdy_q <= NONE;
      sc_wr_prio_q <= 1'b0;
      sc_burst_open_q <= 1'b0;
      sc_mt_req_q <= 1'b0;
    end else begin
      sc_mt_req_q <= mt_valid;
      sc_rd_rdy_q <= sc_rd_head & sc_dep_clear;
      sc_wr_rdy_q <= sc_wr_head & sc_dep_clear;
      sc_wr_prio_q <= sc_wmark_hit | sc_age_hit | sc_promo_hit;
      sc_burst_open_q <= sq_burst_open;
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
  wire sc_has_rd = |sc_rd_rdy_q;
  wire sc_has_wr = |sc_wr_rdy_q;
  wire sc_mt_wait = mt_valid & ~sc_burst_open_q;
  wire sc_can_pick = ~sc_busy_q & ~sc_op_v_q & ~sc_holdoff_q & ~sc_mt_wait & ~sc_flush;
  wire sc_pick_chain = sc_burst_open_q;
  reg [QUEUE_DEPTH-1:0] sc_pick_vec;
  always @(*) begin
    if (sc_burst_open_q) begin
      sc_pick_vec = (sc_bu_nochain_q | ~sc_bu_armed_q) ? NONE : sc_bu_write_q ? sc_wr_rdy_q : sc_rd_rdy_q;
    end else if (sc_has_wr && (sc_wr_prio_q || !sc_has_rd)) begin
      sc_pick_vec = sc_wr_rdy_q;
    end else begin
      sc_pick_vec = sc_rd_rdy_q;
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
  wire [DEV_ADDR_W-1:0] sc_pk_mask = wrap_mask(sc_wlg_q[sc_pk_idx_q]);
  wire [POS_W-1:0] sc_pk_pos = sc_pos_q[sc_pk_idx_q];
  wire sc_pk_cs = sc_cs_q[sc_pk_idx_q];
  wire sc_pk_write = sc_write_q[sc_pk_idx_q];
  wire [SRC_W-1:0] sc_pk_src = sc_src_q[sc_pk_idx_q];
  wire [DEV_ADDR_W-1:0] sc_pk_addr = (sc_wlg_q[sc_pk_idx_q] != {WRAP_LG_W{1'b0}}) ?
      (sc_lo_q[sc_pk_idx_q] | (sc_pk_pos[DEV_ADDR_W-1:0] & sc_pk_mask)) : sc_pk_pos[DEV_ADDR_W-1:0];
  wire sc_fetch = sc_pk_v_q & ~sc_flush & ~(sc_mt_wait & ~sc_pk_chain_q);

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
        sc_f_rem_q <= sc_rem_q[sc_pk_idx_q];
        sc_f_addr_q <= sc_pk_addr;
        sc_f_wlg_q <= sc_wlg_q[sc_pk_idx_q];
        sc_f_dwrap_q <= sc_dwrap_q[sc_pk_idx_q];
        sc_f_failed_q <= sc_failed_q[sc_pk_idx_q];
        sc_f_write_q <= sc_pk_write;
        sc_f_cs_q <= sc_pk_cs;
        sc_f_src_q <= sc_pk_src;
        sc_f_tag_q <= sc_tag_q[sc_pk_idx_q];
        sc_f_first_q <= ~sc_started_q[sc_pk_idx_q];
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
  wire sc_load = sc_sl_done & ~sc_flush & (sc_sl_n != CNT_ZERO) & (~sc_f_chain_q | sc_chain_ok_q);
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
  wire sc_op_drop = sc_op_v_q & ~sc_op_mt_q &
      (sc_op_chain_q ? (~sc_burst_open_q | sc_flush) :
                       (~sc_op_offered_q & (sc_burst_open_q | sc_flush | sc_mt_req_q)));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_busy_q <= 1'b0;
      sc_holdoff_q <= 1'b0;
    end else begin
      if (sc_pick) begin
        sc_busy_q <= 1'b1;
      end else if (sc_sl_done || sc_flush || (sc_pk_v_q && !sc_fetch)) begin
        sc_busy_q <= 1'b0;
      end
      sc_holdoff_q <= sc_op_fire | sc_flush | sc_op_drop;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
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
        sc_op_strobe_q <= cfg_strobe[sc_f_cs_q*STROBE_W+:STROBE_W];
        sc_op_deskew_q <= cfg_deskew[sc_f_cs_q*DESKEW_BUS_W+:DESKEW_BUS_W];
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
  assign sc_idle = ~|sc_alloc_q & ~sc_op_v_q & ~sc_busy_q & ~sc_pk_v_q & sc_cf_empty & ~sc_c_v_q & sq_idle;

endmodule
