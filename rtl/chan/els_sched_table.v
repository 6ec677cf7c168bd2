// Scheduler entry table: enqueue pipeline, age and dependency matrices, and the ready bits.
module els_sched_table (
    clk,
    rst_n,
    cfg_wrap_mode,
    cfg_wrap_lg,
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
    sc_empty,
    sc_run_q,
    sc_rd_rdy_q,
    sc_wr_rdy_q,
    sc_wr_prio_q,
    sc_cs_q,
    sc_rewound_q,
    sc_pk_idx,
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
    sc_op_idx,
    sc_op_pos_next,
    sc_op_rem_next,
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
  localparam integer AGE_CNT_W = AGE_W + 1;
  localparam [QUEUE_DEPTH-1:0] NONE = {QUEUE_DEPTH{1'b0}};
  localparam [CNT_W-1:0] CNT_ZERO = {CNT_W{1'b0}};

  input wire clk;
  input wire rst_n;

  // CONFIGURATION
  input wire [CS_PER_CH-1:0] cfg_wrap_mode;
  input wire [CS_PER_CH*WRAP_LG_W-1:0] cfg_wrap_lg;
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
  output wire sc_empty;
  output reg sc_run_q;  // low in reset, so neither port takes a request

  // READY ENTRIES
  output reg [QUEUE_DEPTH-1:0] sc_rd_rdy_q;
  output reg [QUEUE_DEPTH-1:0] sc_wr_rdy_q;
  output reg sc_wr_prio_q;
  output reg [QUEUE_DEPTH-1:0] sc_cs_q;
  output reg [QUEUE_DEPTH-1:0] sc_rewound_q;  // cut this burst, later completions ignored

  // FIELDS OF THE PICKED ENTRY
  input wire [QUEUE_IDX_W-1:0] sc_pk_idx;
  output wire [POS_W-1:0] sc_pk_pos;
  output wire [CNT_W-1:0] sc_pk_rem;
  output wire [DEV_ADDR_W-1:0] sc_pk_addr;
  output wire [WRAP_LG_W-1:0] sc_pk_wlg;
  output wire sc_pk_dwrap;
  output wire sc_pk_failed;
  output wire sc_pk_write;
  output wire sc_pk_cs;
  output wire [SRC_W-1:0] sc_pk_src;
  output wire [TAG_W-1:0] sc_pk_tag;
  output wire sc_pk_started;

  // PROGRESS AT ISSUE
  input wire sc_issue;
  input wire sc_issue_leave;
  input wire [QUEUE_IDX_W-1:0] sc_op_idx;
  input wire [POS_W-1:0] sc_op_pos_next;
  input wire [CNT_W-1:0] sc_op_rem_next;

  // COMPLETIONS
  input wire sc_cpl_done;
  input wire sc_cpl_rewind;
  input wire sc_cpl_fail;
  input wire [QUEUE_IDX_W-1:0] sc_cpl_idx;
  input wire [POS_W-1:0] sc_cpl_pos;
  input wire [CNT_W-1:0] sc_cpl_rem;

  integer i;
  integer j;
  integer ci;
  integer cj;

  // ENTRY STATE
  reg [QUEUE_DEPTH-1:0] sc_alloc_q;  // slot taken, entry written or on its way in
  reg [QUEUE_DEPTH-1:0] sc_valid_q;
  reg [QUEUE_DEPTH-1:0] sc_write_q;
  reg [QUEUE_DEPTH-1:0] sc_dwrap_q;  // runs as device wrap commands
  reg [QUEUE_DEPTH-1:0] sc_started_q;
  reg [QUEUE_DEPTH-1:0] sc_failed_q;  // RWDS timeout seen, rest goes out as skips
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
  reg [3:0] sc_tick_q;

  // ENQUEUE PIPELINE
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

  // ENQUEUE STAGE 1, SLOT
  wire sc_enq_fire = enq_valid & enq_ready;
  wire [QUEUE_IDX_W-1:0] sc_free_idx = first_one(~sc_alloc_q);

  assign enq_ready = sc_run_q & ~&sc_alloc_q;
  assign sc_free   = ones(~sc_alloc_q);
  assign sc_empty  = ~|sc_alloc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_run_q <= 1'b0;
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
      sc_run_q  <= 1'b1;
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

  // LEAVING ENTRIES
  wire [QUEUE_DEPTH-1:0] sc_leave_issue = onehot(sc_issue_leave, sc_op_idx);
  wire [QUEUE_DEPTH-1:0] sc_leave_cpl = onehot(sc_cpl_done, sc_cpl_idx);
  wire [QUEUE_DEPTH-1:0] sc_leave = sc_leave_issue | sc_leave_cpl;
  wire [QUEUE_DEPTH-1:0] sc_e2_onehot = onehot(sc_e2_v_q, sc_e2_idx_q);
  wire [QUEUE_DEPTH-1:0] sc_e1_onehot = onehot(sc_enq_fire, sc_free_idx);

  // HAZARDS AGAINST QUEUED ENTRIES
  // A read waits for every older overlapping write, a write for every older
  // overlapping read, so a dependency always points at an older entry.
  reg  [QUEUE_DEPTH-1:0] sc_e2_dep;
  always @(*) begin
    for (cj = 0; cj < QUEUE_DEPTH; cj = cj + 1) begin
      sc_e2_dep[cj] = sc_valid_q[cj] & ~sc_leave[cj] & (sc_cs_q[cj] == sc_e2_cs_q) &
                     (sc_write_q[cj] != sc_e2_write_q) &
                     (sc_lo_q[cj] <= sc_e2_hi_q) & (sc_e2_lo_q <= sc_hi_q[cj]);
    end
  end

  // ENTRY UPDATE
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
          if (sc_cpl_rewind && (sc_cpl_idx == i[QUEUE_IDX_W-1:0])) begin
            sc_pos_q[i] <= sc_cpl_pos;
            sc_rem_q[i] <= sc_cpl_rem;
            sc_rewound_q[i] <= 1'b1;
          end else if (sc_issue && (sc_op_idx == i[QUEUE_IDX_W-1:0])) begin
            sc_pos_q[i] <= sc_op_pos_next;
            sc_rem_q[i] <= sc_op_rem_next;
            sc_started_q[i] <= 1'b1;
            sc_rewound_q[i] <= 1'b0;
          end
          if (sc_cpl_fail && (sc_cpl_idx == i[QUEUE_IDX_W-1:0])) begin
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
      sc_rd_rdy_q  <= NONE;
      sc_wr_rdy_q  <= NONE;
      sc_wr_prio_q <= 1'b0;
    end else begin
      sc_rd_rdy_q  <= sc_rd_head & sc_dep_clear;
      sc_wr_rdy_q  <= sc_wr_head & sc_dep_clear;
      sc_wr_prio_q <= sc_wmark_hit | sc_age_hit | sc_promo_hit;
    end
  end

  // FIELDS OF THE PICKED ENTRY
  wire [DEV_ADDR_W-1:0] sc_pk_mask = wrap_mask(sc_wlg_q[sc_pk_idx]);

  assign sc_pk_pos = sc_pos_q[sc_pk_idx];
  assign sc_pk_rem = sc_rem_q[sc_pk_idx];
  assign sc_pk_wlg = sc_wlg_q[sc_pk_idx];
  assign sc_pk_dwrap = sc_dwrap_q[sc_pk_idx];
  assign sc_pk_failed = sc_failed_q[sc_pk_idx];
  assign sc_pk_write = sc_write_q[sc_pk_idx];
  assign sc_pk_cs = sc_cs_q[sc_pk_idx];
  assign sc_pk_src = sc_src_q[sc_pk_idx];
  assign sc_pk_tag = sc_tag_q[sc_pk_idx];
  assign sc_pk_started = sc_started_q[sc_pk_idx];
  assign sc_pk_addr = (sc_wlg_q[sc_pk_idx] != {WRAP_LG_W{1'b0}}) ?
      (sc_lo_q[sc_pk_idx] | (sc_pk_pos[DEV_ADDR_W-1:0] & sc_pk_mask)) : sc_pk_pos[DEV_ADDR_W-1:0];

endmodule
