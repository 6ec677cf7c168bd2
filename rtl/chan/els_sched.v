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
    mt_deskew,
    sc_hold,
    sc_block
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

  // TRAFFIC STOPS
  input wire sc_hold;  // no traffic op starts or chains
  input wire [CS_PER_CH-1:0] sc_block;  // no traffic op of this CS starts or chains

  localparam integer POS_W = DEV_ADDR_W + 1;
  localparam integer CNT_W = LEN_W + 1;

  // TABLE TO ISSUE
  wire sc_empty;
  wire sc_run_q;
  wire [QUEUE_DEPTH-1:0] sc_rd_rdy_q;
  wire [QUEUE_DEPTH-1:0] sc_wr_rdy_q;
  wire sc_wr_prio_q;
  wire [QUEUE_DEPTH-1:0] sc_cs_q;
  wire [QUEUE_DEPTH-1:0] sc_rewound_q;
  wire [POS_W-1:0] sc_pk_pos;
  wire [CNT_W-1:0] sc_pk_rem;
  wire [DEV_ADDR_W-1:0] sc_pk_addr;
  wire [WRAP_LG_W-1:0] sc_pk_wlg;
  wire sc_pk_dwrap;
  wire sc_pk_failed;
  wire sc_pk_write;
  wire sc_pk_cs;
  wire [SRC_W-1:0] sc_pk_src;
  wire [TAG_W-1:0] sc_pk_tag;
  wire sc_pk_started;

  // ISSUE TO TABLE
  wire [QUEUE_IDX_W-1:0] sc_pk_idx_q;
  wire sc_issue;
  wire sc_issue_leave;
  wire [QUEUE_IDX_W-1:0] sc_op_idx_q;
  wire [POS_W-1:0] sc_op_pos_next_q;
  wire [CNT_W-1:0] sc_op_rem_next_q;
  wire sc_cpl_done;
  wire sc_cpl_rewind;
  wire sc_cpl_fail;
  wire [QUEUE_IDX_W-1:0] sc_cpl_idx;
  wire [POS_W-1:0] sc_cpl_pos;
  wire [CNT_W-1:0] sc_cpl_rem;

  // ENTRY TABLE
  els_sched_table u_table (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_wrap_mode (cfg_wrap_mode),
      .cfg_wrap_lg   (cfg_wrap_lg),
      .cfg_wr_age    (cfg_wr_age),
      .cfg_wr_wmark  (cfg_wr_wmark),
      .enq_valid     (enq_valid),
      .enq_ready     (enq_ready),
      .enq_write     (enq_write),
      .enq_src       (enq_src),
      .enq_tag       (enq_tag),
      .enq_cs        (enq_cs),
      .enq_addr      (enq_addr),
      .enq_len       (enq_len),
      .enq_wrap_lg   (enq_wrap_lg),
      .sc_free       (sc_free),
      .sc_empty      (sc_empty),
      .sc_run_q      (sc_run_q),
      .sc_rd_rdy_q   (sc_rd_rdy_q),
      .sc_wr_rdy_q   (sc_wr_rdy_q),
      .sc_wr_prio_q  (sc_wr_prio_q),
      .sc_cs_q       (sc_cs_q),
      .sc_rewound_q  (sc_rewound_q),
      .sc_pk_idx     (sc_pk_idx_q),
      .sc_pk_pos     (sc_pk_pos),
      .sc_pk_rem     (sc_pk_rem),
      .sc_pk_addr    (sc_pk_addr),
      .sc_pk_wlg     (sc_pk_wlg),
      .sc_pk_dwrap   (sc_pk_dwrap),
      .sc_pk_failed  (sc_pk_failed),
      .sc_pk_write   (sc_pk_write),
      .sc_pk_cs      (sc_pk_cs),
      .sc_pk_src     (sc_pk_src),
      .sc_pk_tag     (sc_pk_tag),
      .sc_pk_started (sc_pk_started),
      .sc_issue      (sc_issue),
      .sc_issue_leave(sc_issue_leave),
      .sc_op_idx     (sc_op_idx_q),
      .sc_op_pos_next(sc_op_pos_next_q),
      .sc_op_rem_next(sc_op_rem_next_q),
      .sc_cpl_done   (sc_cpl_done),
      .sc_cpl_rewind (sc_cpl_rewind),
      .sc_cpl_fail   (sc_cpl_fail),
      .sc_cpl_idx    (sc_cpl_idx),
      .sc_cpl_pos    (sc_cpl_pos),
      .sc_cpl_rem    (sc_cpl_rem)
  );

  // ISSUE AND COMPLETION
  els_sched_issue u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg_lat         (cfg_lat),
      .cfg_ck_div      (cfg_ck_div),
      .cfg_page_lg     (cfg_page_lg),
      .cfg_cs_max      (cfg_cs_max),
      .sc_hold         (sc_hold),
      .sc_block        (sc_block),
      .sc_idle         (sc_idle),
      .rb_free         (rb_free),
      .sc_rsv_valid    (sc_rsv_valid),
      .sc_rsv_words    (sc_rsv_words),
      .sc_op_valid     (sc_op_valid),
      .sq_op_ready     (sq_op_ready),
      .sc_op_kind      (sc_op_kind),
      .sc_op_chain     (sc_op_chain),
      .sc_op_cs        (sc_op_cs),
      .sc_op_tmpl      (sc_op_tmpl),
      .sc_op_addr      (sc_op_addr),
      .sc_op_len       (sc_op_len),
      .sc_op_dest      (sc_op_dest),
      .sc_op_tag       (sc_op_tag),
      .sc_op_first     (sc_op_first),
      .sc_op_last      (sc_op_last),
      .sc_op_rsv       (sc_op_rsv),
      .sc_op_strobe    (sc_op_strobe),
      .sc_op_deskew    (sc_op_deskew),
      .sq_burst_open   (sq_burst_open),
      .sq_idle         (sq_idle),
      .rp_cpl_valid    (rp_cpl_valid),
      .rp_cpl_status   (rp_cpl_status),
      .rp_cpl_bytes    (rp_cpl_bytes),
      .mt_valid        (mt_valid),
      .mt_ready        (mt_ready),
      .mt_kind         (mt_kind),
      .mt_cs           (mt_cs),
      .mt_tmpl         (mt_tmpl),
      .mt_addr         (mt_addr),
      .mt_len          (mt_len),
      .mt_dest         (mt_dest),
      .mt_strobe       (mt_strobe),
      .mt_deskew       (mt_deskew),
      .sc_empty        (sc_empty),
      .sc_run_q        (sc_run_q),
      .sc_rd_rdy_q     (sc_rd_rdy_q),
      .sc_wr_rdy_q     (sc_wr_rdy_q),
      .sc_wr_prio_q    (sc_wr_prio_q),
      .sc_cs_q         (sc_cs_q),
      .sc_rewound_q    (sc_rewound_q),
      .sc_pk_idx_q     (sc_pk_idx_q),
      .sc_pk_pos       (sc_pk_pos),
      .sc_pk_rem       (sc_pk_rem),
      .sc_pk_addr      (sc_pk_addr),
      .sc_pk_wlg       (sc_pk_wlg),
      .sc_pk_dwrap     (sc_pk_dwrap),
      .sc_pk_failed    (sc_pk_failed),
      .sc_pk_write     (sc_pk_write),
      .sc_pk_cs        (sc_pk_cs),
      .sc_pk_src       (sc_pk_src),
      .sc_pk_tag       (sc_pk_tag),
      .sc_pk_started   (sc_pk_started),
      .sc_issue        (sc_issue),
      .sc_issue_leave  (sc_issue_leave),
      .sc_op_idx_q     (sc_op_idx_q),
      .sc_op_pos_next_q(sc_op_pos_next_q),
      .sc_op_rem_next_q(sc_op_rem_next_q),
      .sc_cpl_done     (sc_cpl_done),
      .sc_cpl_rewind   (sc_cpl_rewind),
      .sc_cpl_fail     (sc_cpl_fail),
      .sc_cpl_idx      (sc_cpl_idx),
      .sc_cpl_pos      (sc_cpl_pos),
      .sc_cpl_rem      (sc_cpl_rem)
  );

endmodule
