// XIP line buffer: eight 64-byte lines, demand fills, sequential prefetch and invalidation.
module els_xip_buf (
    clk,
    rst_n,
    dft_cg_enable,
    cfg_gate_hold,
    pm_close,
    xb_fill_idle,
    pf_depth,
    rg_xip_flush,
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
    xb_rd_last,
    xb_xrq_valid,
    ad_xrq_ready,
    ad_xrq_drop,
    xb_xrq_cs,
    xb_xrq_addr,
    xb_xrq_prefetch,
    xb_xrq_line,
    ad_inv_valid,
    ad_inv_addr,
    ad_inv_len,
    sc_free,
    rp_xw_valid,
    rp_xw_line,
    rp_xw_word,
    rp_xw_data,
    rp_xw_err
);

  `include "els_defs.vh"

  localparam integer TAG_BITS = AXI_ADDR_W - XIP_LINE_LG;  // line address
  localparam integer SLOT_W = XIP_LINE_W + XIP_WORD_W;  // word index in the store
  localparam integer SLOTS = XIP_LINES * XIP_WORDS;
  localparam integer WORD_LG = 3;  // 8-byte words
  localparam integer BLOCK_LG = 9;  // invalidation chunks stay inside 512 bytes
  localparam integer REQ_W = XIP_LINE_W + (AXI_ADDR_W - WORD_LG) + CS_IDX_W + 1;
  localparam integer PLRU_W = XIP_LINES - 1;
  localparam [QUEUE_CNT_W-1:0] PF_MIN_FREE = 4'd2;

  // Line states
  localparam [1:0] LINE_FREE = 2'd0;
  localparam [1:0] LINE_ALLOC = 2'd1;  // fill request not yet taken by the decoder
  localparam [1:0] LINE_FILL = 2'd2;  // fill words on their way
  localparam [1:0] LINE_VALID = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire dft_cg_enable;
  input wire [PWR_HOLD_W-1:0] cfg_gate_hold;  // cycles the line store clock stays on after use
  input wire pm_close;
  output wire xb_fill_idle;  // no fill requested or on its way
  input wire [PF_DEPTH_W-1:0] pf_depth;
  input wire rg_xip_flush;  // address map moved, every line goes stale

  // BEATS FROM THE PORT
  input wire xp_bt_valid;
  output wire xb_bt_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // The line store returns whole words, so the byte offset is not needed
  input wire [AXI_ADDR_W-1:0] xp_bt_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CS_IDX_W-1:0] xp_bt_cs;
  input wire [AXI_RESP_W-1:0] xp_bt_resp;
  input wire xp_bt_first;
  input wire xp_bt_end;
  input wire [XIP_ID_W-1:0] xp_bt_id;
  input wire xp_bt_last;
  input wire xp_bt_pin;  // first beat of a burst whose line was fetched ahead
  input wire [XIP_LINE_W-1:0] xp_bt_pin_line;
  input wire xp_bt_old;  // decoded before the last flush
  input wire xp_bt_keep;  // segment line stays bound for a later visit
  input wire xp_bt_revisit;  // segment returns to the line the burst kept

  // LOOKAHEAD FROM THE AR STAGE
  input wire xp_la_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Fills start on a word, so the byte offset is not needed
  input wire [AXI_ADDR_W-1:0] xp_la_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CS_IDX_W-1:0] xp_la_cs;
  output wire xb_la_pin;
  output wire [XIP_LINE_W-1:0] xb_la_line;

  // READ DATA TO THE PORT
  output wire xb_rd_valid;
  input wire xp_rd_ready;
  output wire [XIP_ID_W-1:0] xb_rd_id;
  output wire [AXI_DATA_W-1:0] xb_rd_data;
  output wire [AXI_RESP_W-1:0] xb_rd_resp;
  output wire xb_rd_last;

  // FILL AND PREFETCH REQUESTS
  output wire xb_xrq_valid;
  input wire ad_xrq_ready;
  input wire ad_xrq_drop;
  output wire [CS_IDX_W-1:0] xb_xrq_cs;
  output wire [AXI_ADDR_W-1:0] xb_xrq_addr;
  output wire xb_xrq_prefetch;
  output wire [XIP_LINE_W-1:0] xb_xrq_line;

  // INVALIDATION
  input wire ad_inv_valid;
  input wire [AXI_ADDR_W-1:0] ad_inv_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  // A write chunk never crosses 512 bytes, so the upper length bits are zero
  input wire [LEN_W-1:0] ad_inv_len;
  /* verilator lint_on UNUSEDSIGNAL */

  input wire [NUM_CH*QUEUE_CNT_W-1:0] sc_free;

  // FILL WORDS
  input wire [NUM_CH-1:0] rp_xw_valid;
  input wire [NUM_CH*XIP_LINE_W-1:0] rp_xw_line;
  input wire [NUM_CH*XIP_WORD_W-1:0] rp_xw_word;
  input wire [NUM_CH*AXI_DATA_W-1:0] rp_xw_data;
  input wire [NUM_CH-1:0] rp_xw_err;

  integer i;
  integer ch;

  // LINE STATE
  reg [1:0] line_state_q[0:XIP_LINES-1];
  reg [TAG_BITS-1:0] line_tag_q[0:XIP_LINES-1];
  reg [XIP_LINES-1:0] line_stale_q;  // never hit again, freed after its reader
  reg [XIP_LINES-1:0] line_reader_q;  // bound to the segment being read out
  reg [XIP_LINES-1:0] line_pf_q;  // allocated by a prefetch
  reg [XIP_LINES-1:0] line_pin_q;  // fetched ahead for a burst that has not reached S1
  reg [SLOTS-1:0] line_arrived_q;
  reg [SLOTS-1:0] line_werr_q;
  reg [AXI_DATA_W-1:0] line_data_q[0:SLOTS-1];
  reg [PLRU_W-1:0] plru_q;

  // LINE CLASSES
  reg [XIP_LINES-1:0] line_used;
  reg [XIP_LINES-1:0] line_evictable;
  reg [XIP_LINES-1:0] line_done;  // every fill word arrived
  reg [XIP_LINES-1:0] line_pf_wait;  // prefetch still waiting for the decoder
  always @* begin
    for (i = 0; i < XIP_LINES; i = i + 1) begin
      line_used[i] = (line_state_q[i] != LINE_FREE);
      line_done[i] = &line_arrived_q[i*XIP_WORDS+:XIP_WORDS];
      line_evictable[i] = (line_state_q[i] == LINE_FREE) ||
          ((line_state_q[i] == LINE_VALID) && !line_reader_q[i] && !line_stale_q[i] &&
           !line_pin_q[i]);
      line_pf_wait[i] = (line_state_q[i] == LINE_ALLOC) && line_pf_q[i];
    end
  end

  // VICTIM CHOICE
  // A free line goes first; otherwise the PLRU tree is walked, turning away from any
  // subtree without an evictable line.
  reg [XIP_LINE_W-1:0] free_idx;
  reg any_free;
  always @* begin
    any_free = 1'b0;
    free_idx = {XIP_LINE_W{1'b0}};
    for (i = XIP_LINES - 1; i >= 0; i = i - 1) begin
      if (line_state_q[i] == LINE_FREE) begin
        any_free = 1'b1;
        free_idx = i[XIP_LINE_W-1:0];
      end
    end
  end

  wire plru_ok_lo = |line_evictable[3:0];
  wire plru_ok_hi = |line_evictable[7:4];
  wire plru_dir0 = plru_q[0] ? plru_ok_hi : !plru_ok_lo;
  wire [3:0] plru_quad = plru_dir0 ? line_evictable[7:4] : line_evictable[3:0];
  wire plru_node1 = plru_dir0 ? plru_q[2] : plru_q[1];
  wire plru_dir1 = plru_node1 ? |plru_quad[3:2] : !(|plru_quad[1:0]);
  wire [1:0] plru_pair = plru_dir1 ? plru_quad[3:2] : plru_quad[1:0];
  wire plru_node2 = plru_q[3+{plru_dir0, plru_dir1}];
  wire plru_dir2 = plru_node2 ? plru_pair[1] : !plru_pair[0];

  wire victim_ok = |line_evictable;
  wire [XIP_LINE_W-1:0] victim_idx = any_free ? free_idx : {plru_dir0, plru_dir1, plru_dir2};

  // REQUEST FIFO
  wire req_full;
  wire req_empty;
  wire req_push;
  wire [REQ_W-1:0] req_push_data;
  wire [REQ_W-1:0] req_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the bound checker only
  wire [1:0] req_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire req_pop = xb_xrq_valid && ad_xrq_ready;

  els_fifo #(
      .DEPTH (2),
      .ADDR_W(1),
      .DATA_W(REQ_W)
  ) u_req_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (req_push),
      .push_data(req_push_data),
      .full     (req_full),
      .pop      (req_pop),
      .pop_data (req_head),
      .empty    (req_empty),
      .count    (req_count)
  );

  wire [XIP_LINE_W-1:0] req_head_line;
  wire [AXI_ADDR_W-WORD_LG-1:0] req_head_word;
  assign {req_head_line, req_head_word, xb_xrq_cs, xb_xrq_prefetch} = req_head;
  assign xb_xrq_valid = !req_empty;
  assign xb_xrq_addr = {req_head_word, {WORD_LG{1'b0}}};
  assign xb_xrq_line = req_head_line;

  // S1: BIND A SEGMENT TO ITS LINE
  wire [  TAG_BITS-1:0] s1_tag = xp_bt_addr[AXI_ADDR_W-1:XIP_LINE_LG];
  reg  [ XIP_LINES-1:0] s1_match;
  reg  [XIP_LINE_W-1:0] s1_match_idx;
  always @* begin
    s1_match_idx = {XIP_LINE_W{1'b0}};
    for (i = 0; i < XIP_LINES; i = i + 1) begin
      s1_match[i] = line_used[i] && !line_stale_q[i] && (line_tag_q[i] == s1_tag);
      if (s1_match[i]) begin
        s1_match_idx = i[XIP_LINE_W-1:0];
      end
    end
  end

  reg s2_valid_q;
  wire s2_leave;
  wire s2_open = !s2_valid_q || s2_leave;

  wire s1_lines = (xp_bt_resp == RESP_OKAY);
  wire s1_bind_need = xp_bt_valid && s1_lines && xp_bt_first;
  wire s1_present = |s1_match;
  // A demand read never binds a prefetch that the decoder may still drop; it waits for the answer
  wire s1_hold_pf = |(s1_match & line_pf_wait);
  wire s1_can_alloc = victim_ok && !req_full;

  // A wrap that comes back to its first line takes the line it kept, with no lookup. A write
  // may have made that line stale since, and a refill would mix two versions in one line.
  reg [XIP_LINE_W-1:0] kept_line_q;
  wire s1_rebind = xp_bt_revisit;

  wire s1_go = xp_bt_valid && s2_open && (!s1_lines || !xp_bt_first || s1_rebind ||
      (s1_present ? !s1_hold_pf : s1_can_alloc));
  wire s1_bind = s1_go && s1_bind_need;
  wire s1_alloc = s1_bind && !s1_rebind && !s1_present;
  wire [XIP_LINE_W-1:0] s1_bind_idx = s1_rebind ? kept_line_q :
      s1_present ? s1_match_idx : victim_idx;

  assign xb_bt_ready = s1_go;

  reg [XIP_LINE_W-1:0] seg_line_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seg_line_q  <= {XIP_LINE_W{1'b0}};
      kept_line_q <= {XIP_LINE_W{1'b0}};
    end else if (s1_bind) begin
      seg_line_q <= s1_bind_idx;
      if (xp_bt_keep) begin
        kept_line_q <= s1_bind_idx;
      end
    end
  end
  wire [XIP_LINE_W-1:0] s1_line = xp_bt_first ? s1_bind_idx : seg_line_q;

  // S2: WAIT FOR THE WORD, THEN HAND IT TO THE R REGISTER
  reg [SLOT_W-1:0] s2_slot_q;
  reg s2_end_q;
  reg s2_keep_q;
  reg [AXI_RESP_W-1:0] s2_resp_q;
  reg [XIP_ID_W-1:0] s2_id_q;
  reg s2_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s2_slot_q <= {SLOT_W{1'b0}};
      s2_end_q <= 1'b0;
      s2_keep_q <= 1'b0;
      s2_resp_q <= RESP_OKAY;
      s2_id_q <= {XIP_ID_W{1'b0}};
      s2_last_q <= 1'b0;
    end else if (s2_open) begin
      s2_valid_q <= s1_go;
      if (s1_go) begin
        s2_slot_q <= {s1_line, xp_bt_addr[XIP_LINE_LG-1:WORD_LG]};
        s2_end_q  <= xp_bt_end;
        s2_keep_q <= xp_bt_keep;
        s2_resp_q <= xp_bt_resp;
        s2_id_q   <= xp_bt_id;
        s2_last_q <= xp_bt_last;
      end
    end
  end

  wire s2_lines = (s2_resp_q == RESP_OKAY);
  wire [XIP_LINE_W-1:0] s2_line = s2_slot_q[SLOT_W-1:XIP_WORD_W];
  assign xb_rd_valid = s2_valid_q && (!s2_lines || line_arrived_q[s2_slot_q]);
  assign s2_leave = xb_rd_valid && xp_rd_ready;
  assign xb_rd_id = s2_id_q;
  assign xb_rd_last = s2_last_q;
  // An error word returns zero, since a refused fill never wrote its words
  assign xb_rd_data = (s2_lines && !line_werr_q[s2_slot_q]) ? line_data_q[s2_slot_q] :
      {AXI_DATA_W{1'b0}};
  assign xb_rd_resp = !s2_lines ? s2_resp_q : line_werr_q[s2_slot_q] ? RESP_SLVERR : RESP_OKAY;
  wire s2_release = s2_leave && s2_lines && s2_end_q && !s2_keep_q;

  // LOOKAHEAD
  // A burst whose first line is absent gets its fill request at the AR stage, so misses of
  // queued bursts overlap. The line stays pinned until that burst reaches S1.
  wire [TAG_BITS-1:0] la_tag = xp_la_addr[AXI_ADDR_W-1:XIP_LINE_LG];
  reg [XIP_LINES-1:0] la_match;
  always @* begin
    for (i = 0; i < XIP_LINES; i = i + 1) begin
      la_match[i] = line_used[i] && !line_stale_q[i] && (line_tag_q[i] == la_tag);
    end
  end

  // A lookahead shares the cycle with a hit in S1, which is the common case for bursts that
  // arrive back to back, but never takes the line S1 is binding
  wire la_clash = s1_alloc || (s1_bind && (s1_bind_idx == victim_idx));
  wire la_alloc = xp_la_valid && !la_clash && !(|la_match) && victim_ok && !req_full;
  wire unpin = xp_bt_valid && xb_bt_ready && xp_bt_pin;
  assign xb_la_pin  = la_alloc;
  assign xb_la_line = victim_idx;

  // PREFETCH WALK
  reg pf_valid_q;
  reg [TAG_BITS-1:0] pf_tag_q;
  reg [PF_DEPTH_W-1:0] pf_left_q;
  reg [CS_IDX_W-1:0] pf_cs_q;

  reg [XIP_LINES-1:0] pf_match;
  always @* begin
    for (i = 0; i < XIP_LINES; i = i + 1) begin
      pf_match[i] = line_used[i] && !line_stale_q[i] && (line_tag_q[i] == pf_tag_q);
    end
  end

  wire [QUEUE_CNT_W-1:0] pf_ch_free = sc_free[pf_cs_q[CS_IDX_W-1]*QUEUE_CNT_W+:QUEUE_CNT_W];
  // The walk pauses while S1 binds or a lookahead runs, so no two claim one victim
  wire pf_turn = pf_valid_q && !s1_bind && !xp_la_valid;
  wire pf_present = |pf_match;
  wire pf_room = victim_ok && (pf_ch_free >= PF_MIN_FREE);
  wire pf_alloc = pf_turn && !pm_close && !pf_present && req_empty && pf_room;
  wire pf_step = pf_turn && !pm_close && (pf_present || pf_alloc);
  wire pf_cancel = pf_turn && (pm_close || (!pf_present && req_empty && !pf_room));
  wire pf_start = s1_bind && (pf_depth != {PF_DEPTH_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_valid_q <= 1'b0;
      pf_tag_q <= {TAG_BITS{1'b0}};
      pf_left_q <= {PF_DEPTH_W{1'b0}};
      pf_cs_q <= {CS_IDX_W{1'b0}};
    end else if (pf_start) begin
      pf_valid_q <= 1'b1;
      pf_tag_q <= s1_tag + 1'b1;
      pf_left_q <= pf_depth;
      pf_cs_q <= xp_bt_cs;
    end else if (pf_step) begin
      pf_valid_q <= (pf_left_q != {{(PF_DEPTH_W - 1) {1'b0}}, 1'b1});
      pf_tag_q   <= pf_tag_q + 1'b1;
      pf_left_q  <= pf_left_q - 1'b1;
    end else if (pf_cancel) begin
      pf_valid_q <= 1'b0;
    end
  end

  // ALLOCATION
  wire alloc_any = s1_alloc || la_alloc || pf_alloc;
  wire [TAG_BITS-1:0] alloc_tag = s1_alloc ? s1_tag : la_alloc ? la_tag : pf_tag_q;
  wire [XIP_LINE_W-1:0] touch_idx = s1_bind ? s1_bind_idx : victim_idx;
  wire touch_any = s1_bind || la_alloc || pf_alloc;

  assign req_push = alloc_any;
  assign req_push_data = s1_alloc ?
      {victim_idx, xp_bt_addr[AXI_ADDR_W-1:WORD_LG], xp_bt_cs, 1'b0} : la_alloc ?
      {victim_idx, xp_la_addr[AXI_ADDR_W-1:WORD_LG], xp_la_cs, 1'b0} :
      {victim_idx, pf_tag_q, {(XIP_LINE_LG - WORD_LG) {1'b0}}, pf_cs_q, 1'b1};

  // INVALIDATION STAGE
  // The chunk is compared one cycle after it enters its queue. An AR accepted in the next
  // cycle makes its lookahead and S1 compares after the stale bits are set.
  reg inv_valid_q;
  reg [AXI_ADDR_W-1:0] inv_addr_q;
  reg [BLOCK_LG-1:0] inv_len_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_valid_q <= 1'b0;
      inv_addr_q  <= {AXI_ADDR_W{1'b0}};
      inv_len_q   <= {BLOCK_LG{1'b0}};
    end else begin
      inv_valid_q <= ad_inv_valid;
      if (ad_inv_valid) begin
        inv_addr_q <= ad_inv_addr;
        inv_len_q  <= ad_inv_len[BLOCK_LG-1:0];
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the line bits of the last byte are compared
  wire [  BLOCK_LG-1:0] inv_end = inv_addr_q[BLOCK_LG-1:0] + inv_len_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [XIP_LINE_W-1:0] inv_first = inv_addr_q[BLOCK_LG-1:XIP_LINE_LG];
  wire [XIP_LINE_W-1:0] inv_last = inv_end[BLOCK_LG-1:XIP_LINE_LG];
  reg  [ XIP_LINES-1:0] inv_hit;
  always @* begin
    for (i = 0; i < XIP_LINES; i = i + 1) begin
      inv_hit[i] = inv_valid_q && line_used[i] &&
          (line_tag_q[i][TAG_BITS-1:BLOCK_LG-XIP_LINE_LG] == inv_addr_q[AXI_ADDR_W-1:BLOCK_LG]) &&
          (line_tag_q[i][XIP_LINE_W-1:0] >= inv_first) && (line_tag_q[i][XIP_LINE_W-1:0] <= inv_last);
    end
  end

  // FILL WORDS
  reg [SLOTS-1:0] fill_set;
  reg [SLOTS-1:0] fill_err;
  reg [XIP_LINES-1:0] fill_line_err;
  always @* begin
    fill_set = {SLOTS{1'b0}};
    fill_err = {SLOTS{1'b0}};
    fill_line_err = {XIP_LINES{1'b0}};
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
      if (rp_xw_valid[ch]) begin
        fill_set[{
          rp_xw_line[ch*XIP_LINE_W+:XIP_LINE_W], rp_xw_word[ch*XIP_WORD_W+:XIP_WORD_W]
        }] = 1'b1;
        if (rp_xw_err[ch]) begin
          fill_err[{
            rp_xw_line[ch*XIP_LINE_W+:XIP_LINE_W], rp_xw_word[ch*XIP_WORD_W+:XIP_WORD_W]
          }] = 1'b1;
          fill_line_err[rp_xw_line[ch*XIP_LINE_W+:XIP_LINE_W]] = 1'b1;
        end
      end
    end
  end

  // LINE STORE CLOCK GATE
  // Only the store writes need the clock. A line is allocated before its fill request leaves,
  // so the registered enable is up well before the first fill word of any line.
  reg [XIP_LINES-1:0] line_filling;
  always @* begin
    for (i = 0; i < XIP_LINES; i = i + 1) begin
      line_filling[i] = (line_state_q[i] == LINE_ALLOC) || (line_state_q[i] == LINE_FILL);
    end
  end

  wire xb_gate_use = |line_filling;
  assign xb_fill_idle = req_empty && !xb_gate_use;
  reg [PWR_HOLD_W-1:0] xb_gate_hold_q;
  reg xb_gate_en_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xb_gate_hold_q <= {PWR_HOLD_W{1'b0}};
      xb_gate_en_q   <= 1'b0;
    end else begin
      xb_gate_en_q <= xb_gate_use || (xb_gate_hold_q != {PWR_HOLD_W{1'b0}});
      if (xb_gate_use) begin
        xb_gate_hold_q <= cfg_gate_hold;
      end else if (xb_gate_hold_q != {PWR_HOLD_W{1'b0}}) begin
        xb_gate_hold_q <= xb_gate_hold_q - 1'b1;
      end
    end
  end

  wire xb_gate_en = xb_gate_en_q;
  wire xb_gclk;

  els_clk_gate u_store_gate (
      .clk    (clk),
      .en     (xb_gate_en),
      .test_en(dft_cg_enable),
      .gclk   (xb_gclk)
  );

  always @(posedge xb_gclk) begin
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin
      if (rp_xw_valid[ch]) begin
        line_data_q[{
          rp_xw_line[ch*XIP_LINE_W+:XIP_LINE_W], rp_xw_word[ch*XIP_WORD_W+:XIP_WORD_W]
        }] <= rp_xw_data[ch*AXI_DATA_W+:AXI_DATA_W];
      end
    end
  end

  // LINE UPDATE
  // An error word retires its line the way an invalidation does, so the next miss refetches it.
  // A flush retires every line the same way. A line allocated in the flush cycle, or for a
  // burst decoded before the flush, starts stale, because its tag may name another device
  // location under the new map.
  wire alloc_stale = rg_xip_flush || (s1_alloc && xp_bt_old);
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < XIP_LINES; i = i + 1) begin
        line_state_q[i] <= LINE_FREE;
        line_tag_q[i]   <= {TAG_BITS{1'b0}};
      end
      line_stale_q <= {XIP_LINES{1'b0}};
      line_reader_q <= {XIP_LINES{1'b0}};
      line_pf_q <= {XIP_LINES{1'b0}};
      line_pin_q <= {XIP_LINES{1'b0}};
      line_arrived_q <= {SLOTS{1'b0}};
      line_werr_q <= {SLOTS{1'b0}};
    end else begin
      line_arrived_q <= line_arrived_q | fill_set;
      line_werr_q <= line_werr_q | fill_err;
      for (i = 0; i < XIP_LINES; i = i + 1) begin
        if (alloc_any && (victim_idx == i[XIP_LINE_W-1:0])) begin
          line_state_q[i] <= LINE_ALLOC;
          line_tag_q[i] <= alloc_tag;
          line_stale_q[i] <= alloc_stale;
          line_pf_q[i] <= pf_alloc;
          line_arrived_q[i*XIP_WORDS+:XIP_WORDS] <= {XIP_WORDS{1'b0}};
          line_werr_q[i*XIP_WORDS+:XIP_WORDS] <= {XIP_WORDS{1'b0}};
        end else begin
          if (inv_hit[i] || fill_line_err[i] || rg_xip_flush) begin
            line_stale_q[i] <= 1'b1;
          end
          case (line_state_q[i])
            LINE_ALLOC: begin
              if (req_pop && (req_head_line == i[XIP_LINE_W-1:0])) begin
                line_state_q[i] <= (ad_xrq_drop && xb_xrq_prefetch) ? LINE_FREE : LINE_FILL;
                line_pf_q[i] <= 1'b0;
                // A refused fill arrives at once, every word an error
                if (ad_xrq_drop && !xb_xrq_prefetch) begin
                  line_stale_q[i] <= 1'b1;
                  line_arrived_q[i*XIP_WORDS+:XIP_WORDS] <= {XIP_WORDS{1'b1}};
                  line_werr_q[i*XIP_WORDS+:XIP_WORDS] <= {XIP_WORDS{1'b1}};
                end
              end
            end
            LINE_FILL: begin
              if (line_done[i] && !line_stale_q[i]) begin
                line_state_q[i] <= LINE_VALID;
              end else if (line_done[i] && !line_reader_q[i] && !line_pin_q[i]) begin
                line_state_q[i] <= LINE_FREE;
              end
            end
            LINE_VALID: begin
              if (line_stale_q[i] && !line_reader_q[i] && !line_pin_q[i]) begin
                line_state_q[i] <= LINE_FREE;
              end
            end
            default: ;
          endcase
        end
      end
      for (i = 0; i < XIP_LINES; i = i + 1) begin
        if (la_alloc && (victim_idx == i[XIP_LINE_W-1:0])) begin
          line_pin_q[i] <= 1'b1;
        end else if (unpin && (xp_bt_pin_line == i[XIP_LINE_W-1:0])) begin
          line_pin_q[i] <= 1'b0;
        end
        if (s1_bind && (s1_bind_idx == i[XIP_LINE_W-1:0])) begin
          line_reader_q[i] <= 1'b1;
        end else if (s2_release && (s2_line == i[XIP_LINE_W-1:0])) begin
          line_reader_q[i] <= 1'b0;
        end
      end
    end
  end

  // PLRU UPDATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plru_q <= {PLRU_W{1'b0}};
    end else if (touch_any) begin
      plru_q[0] <= !touch_idx[2];
      plru_q[1+touch_idx[2]] <= !touch_idx[1];
      plru_q[3+touch_idx[2:1]] <= !touch_idx[0];
    end
  end

endmodule
