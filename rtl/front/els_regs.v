// APB4 register block with shadowed CS configuration, commit, template table and status.
module els_regs (
    clk,
    rst_n,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq,
    rg_cs_base,
    rg_cs_size_lg,
    rg_cs_en,
    rg_cs_valid,
    rg_cs_var_lat,
    rg_cs_lat,
    rg_cs_wrap_mode,
    rg_cs_wrap_lg,
    rg_cs_ck_div,
    rg_cs_page_lg,
    rg_cs_cs_max,
    rg_cs_hmin,
    rg_cs_timeout,
    rg_cs_wake_pulse,
    rg_cs_wake_time,
    rg_cs_strobe,
    rg_cs_deskew,
    rg_ch_rxdly,
    rg_pf_depth,
    rg_wr_age,
    rg_wr_wmark,
    rg_pattern,
    rg_hold,
    ch_idle,
    rg_xip_flush,
    rg_mt_valid,
    ch_mt_ready,
    rg_mt_kind,
    rg_mt_cs,
    rg_mt_tmpl,
    ch_mt_done,
    ch_timeout_evt,
    ch_tt_idx,
    rg_tt_entry
);

  `include "els_defs.vh"

  input wire clk;
  input wire rst_n;

  // APB4
  input wire [APB_ADDR_W-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [APB_DATA_W-1:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  output wire [APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;

  // ACTIVE PER-CS CONFIGURATION
  output wire [NUM_CS*BASE_W-1:0] rg_cs_base;
  output wire [NUM_CS*SIZE_LG_W-1:0] rg_cs_size_lg;
  output wire [NUM_CS-1:0] rg_cs_en;
  output wire [NUM_CS-1:0] rg_cs_valid;
  output wire [NUM_CS-1:0] rg_cs_var_lat;
  output wire [NUM_CS*LAT_W-1:0] rg_cs_lat;
  output wire [NUM_CS-1:0] rg_cs_wrap_mode;
  output wire [NUM_CS*WRAP_LG_W-1:0] rg_cs_wrap_lg;
  output wire [NUM_CS-1:0] rg_cs_ck_div;
  output wire [NUM_CS*PAGE_LG_W-1:0] rg_cs_page_lg;
  output wire [NUM_CS*CS_MAX_W-1:0] rg_cs_cs_max;
  output wire [NUM_CS*CS_HMIN_W-1:0] rg_cs_hmin;
  output wire [NUM_CS*TIMEOUT_W-1:0] rg_cs_timeout;
  output wire [NUM_CS*WAKE_PULSE_W-1:0] rg_cs_wake_pulse;
  output wire [NUM_CS*WAKE_TIME_W-1:0] rg_cs_wake_time;
  output wire [NUM_CS*STROBE_W-1:0] rg_cs_strobe;
  output wire [NUM_CS*DESKEW_BUS_W-1:0] rg_cs_deskew;

  // GLOBAL SETTINGS
  output wire [NUM_CH*RXDLY_W-1:0] rg_ch_rxdly;
  output wire [PF_DEPTH_W-1:0] rg_pf_depth;
  output wire [AGE_W-1:0] rg_wr_age;
  output wire [QUEUE_CNT_W-1:0] rg_wr_wmark;
  output wire [127:0] rg_pattern;

  // COMMIT DRAIN
  output wire [NUM_CH-1:0] rg_hold;
  input wire [NUM_CH-1:0] ch_idle;

  // XIP LINES FROM THE OLD ADDRESS MAP
  output wire rg_xip_flush;

  // MAINTENANCE OPS PER CHANNEL
  output wire [NUM_CH-1:0] rg_mt_valid;
  input wire [NUM_CH-1:0] ch_mt_ready;
  output wire [NUM_CH*OP_KIND_W-1:0] rg_mt_kind;
  output wire [NUM_CH-1:0] rg_mt_cs;
  output wire [NUM_CH*TMPL_IDX_W-1:0] rg_mt_tmpl;
  input wire [NUM_CH-1:0] ch_mt_done;

  // EVENTS
  input wire [NUM_CH-1:0] ch_timeout_evt;

  // TEMPLATE READS, ENTRY ONE CYCLE AFTER THE INDEX
  input wire [NUM_CH*TMPL_IDX_W-1:0] ch_tt_idx;
  output wire [NUM_CH*TMPL_ENTRY_W-1:0] rg_tt_entry;

  `include "els_regmap.vh"

  localparam integer CFG_WORDS = 5;  // BASE, CFG, TIMING, WAKE_PULSE, WAKE_TIME
  localparam integer CFG_VEC_W = CFG_WORDS * APB_DATA_W;
  localparam integer BASE_OFS = 0;
  localparam integer CFG_OFS = APB_DATA_W;
  localparam integer TIM_OFS = 2 * APB_DATA_W;
  localparam integer WAKE_PULSE_OFS = 3 * APB_DATA_W;
  localparam integer WAKE_TIME_OFS = 4 * APB_DATA_W;
  localparam integer REGION_LSB = AXI_ADDR_W - BASE_W;
  localparam integer MAP_W = BASE_W + SIZE_LG_W + 1;  // BASE, SIZE_LG, EN
  localparam integer PATTERN_WORDS = 4;
  localparam integer TT_WORD_W = 6;
  localparam [APB_ADDR_W-1:0] RSVD_END = REG_PRED_BASE + 14'h1000;  // end of the predictor tables

  // WRITABLE BITS OF THE GLOBAL REGISTERS
  localparam [31:0] MASK_CTRL = 32'h0000_0003;
  localparam [31:0] MASK_SCHED = 32'h0000_0FFF;
  localparam [31:0] MASK_IRQ_EN = 32'h0000_003F;
  localparam [31:0] MASK_CH = 32'h0000_001F;

  // PPROT carries no meaning for this block
  wire rg_unused_pprot = ^pprot;

  // ADDRESS DECODE
  wire [7:0] rg_addr = {paddr[7:2], 2'b00};  // offset in the 256-byte block
  wire [CS_IDX_W-1:0] rg_addr_cs = paddr[7:6];
  wire [2:0] rg_addr_cs_reg = paddr[4:2];
  wire [TT_WORD_W-1:0] rg_addr_tt_word = paddr[7:2];
  wire rg_in_global = (paddr[APB_ADDR_W-1:8] == REG_ID[APB_ADDR_W-1:8]);
  wire rg_in_cs = (paddr[APB_ADDR_W-1:8] == REG_CS_BASE[APB_ADDR_W-1:8]) & ~paddr[5];
  wire rg_in_tmpl = (paddr[APB_ADDR_W-1:8] == REG_TMPL_BASE[APB_ADDR_W-1:8]);

  // Training sets, tracker and predictor answer as zero until their units land
  wire rg_in_rsvd = (paddr >= REG_TSET_BASE) & (paddr < RSVD_END);

  wire rg_sel_id = rg_in_global & (rg_addr[7:0] == REG_ID[7:0]);
  wire rg_sel_ctrl = rg_in_global & (rg_addr[7:0] == REG_CTRL[7:0]);
  wire rg_sel_sched = rg_in_global & (rg_addr[7:0] == REG_SCHED[7:0]);
  wire rg_sel_commit = rg_in_global & (rg_addr[7:0] == REG_COMMIT[7:0]);
  wire rg_sel_status = rg_in_global & (rg_addr[7:0] == REG_STATUS[7:0]);
  wire rg_sel_err = rg_in_global & (rg_addr[7:0] == REG_ERR[7:0]);
  wire rg_sel_irq_en = rg_in_global & (rg_addr[7:0] == REG_IRQ_EN[7:0]);
  wire rg_sel_irq = rg_in_global & (rg_addr[7:0] == REG_IRQ[7:0]);
  wire rg_sel_mnt = rg_in_global & (rg_addr[7:0] == REG_MNT[7:0]);
  wire rg_sel_ch0 = rg_in_global & (rg_addr[7:0] == REG_CH0[7:0]);
  wire rg_sel_ch1 = rg_in_global & (rg_addr[7:0] == REG_CH1[7:0]);
  wire rg_sel_pattern = rg_in_global & (rg_addr[7:4] == REG_PATTERN[7:4]);
  wire rg_mapped = rg_sel_id | rg_sel_ctrl | rg_sel_sched | rg_sel_commit | rg_sel_status |
      rg_sel_err | rg_sel_irq_en | rg_sel_irq | rg_sel_mnt | rg_sel_ch0 | rg_sel_ch1 |
      rg_sel_pattern | rg_in_cs | rg_in_tmpl | rg_in_rsvd;

  // APB PHASES
  reg rg_rd_done_q;  // read data registered, access completes this cycle
  reg [APB_DATA_W-1:0] rg_prdata_q;
  reg rg_rd_err_q;
  reg rg_wr_err_q;
  reg rg_live_q;  // out of reset, so the port may complete transfers
  wire rg_setup = psel & ~penable;
  wire rg_access = psel & penable;
  wire rg_wr = rg_access & pwrite & rg_live_q;
  wire rg_rd_start = rg_access & ~pwrite & ~rg_rd_done_q;

  // GLOBAL REGISTERS
  reg [APB_DATA_W-1:0] rg_ctrl_q;
  reg [APB_DATA_W-1:0] rg_sched_q;
  reg [APB_DATA_W-1:0] rg_irq_en_q;
  reg [APB_DATA_W-1:0] rg_ch0_q;
  reg [APB_DATA_W-1:0] rg_ch1_q;
  reg [PATTERN_WORDS*APB_DATA_W-1:0] rg_pattern_q;
  reg [ERR_W-1:0] rg_err_q;
  reg rg_irq_q;

  wire [APB_DATA_W-1:0] rg_lanes = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

  function [APB_DATA_W-1:0] merge;
    input [APB_DATA_W-1:0] old_value;
    input [APB_DATA_W-1:0] new_value;
    input [APB_DATA_W-1:0] lanes;
    input [APB_DATA_W-1:0] mask;
    begin
      merge = (old_value & ~(lanes & mask)) | (new_value & lanes & mask);
    end
  endfunction

  // CHIP SELECT BLOCKS
  wire [NUM_CS*CFG_VEC_W-1:0] rg_shadow_cfg;
  wire [NUM_CS*CFG_VEC_W-1:0] rg_active_cfg;
  wire [NUM_CS*APB_DATA_W-1:0] rg_cs_rd_data;
  wire [NUM_CS*APB_DATA_W-1:0] rg_strobe_word;
  wire [NUM_CS-1:0] rg_apply;
  wire [CFG_VEC_W-1:0] rg_apply_cfg;
  wire [NUM_CS*MAP_W-1:0] rg_active_map;

  genvar cs;
  generate
    for (cs = 0; cs < NUM_CS; cs = cs + 1) begin : g_cs
      els_regs_cs u_cs (
          .clk           (clk),
          .rst_n         (rst_n),
          .cs_wr_en      (rg_wr & rg_in_cs & (rg_addr_cs == cs)),
          .cs_wr_reg     (rg_addr_cs_reg),
          .cs_wr_data    (pwdata),
          .cs_wr_strb    (pstrb),
          .cs_rd_reg     (rg_addr_cs_reg),
          .cs_rd_data    (rg_cs_rd_data[cs*APB_DATA_W+:APB_DATA_W]),
          .cs_apply      (rg_apply[cs]),
          .cs_apply_cfg  (rg_apply_cfg),
          .cs_shadow_cfg (rg_shadow_cfg[cs*CFG_VEC_W+:CFG_VEC_W]),
          .cs_active_cfg (rg_active_cfg[cs*CFG_VEC_W+:CFG_VEC_W]),
          .cs_strobe_word(rg_strobe_word[cs*APB_DATA_W+:APB_DATA_W]),
          .cs_deskew     (rg_cs_deskew[cs*DESKEW_BUS_W+:DESKEW_BUS_W])
      );

      // ACTIVE FIELDS
      wire [ CFG_VEC_W-1:0] act = rg_active_cfg[cs*CFG_VEC_W+:CFG_VEC_W];
      wire [APB_DATA_W-1:0] strobe_word = rg_strobe_word[cs*APB_DATA_W+:APB_DATA_W];
      assign rg_cs_base[cs*BASE_W+:BASE_W] = act[BASE_OFS+REGION_LSB+:BASE_W];
      assign rg_cs_en[cs] = act[CFG_OFS+CFG_EN];
      assign rg_cs_var_lat[cs] = act[CFG_OFS+CFG_VAR_LAT];
      assign rg_cs_wrap_mode[cs] = act[CFG_OFS+CFG_WRAP_MODE];
      assign rg_cs_ck_div[cs] = act[CFG_OFS+CFG_CK_DIV];
      assign rg_cs_lat[cs*LAT_W+:LAT_W] = act[CFG_OFS+CFG_LAT_LSB+:LAT_W];
      assign rg_cs_wrap_lg[cs*WRAP_LG_W+:WRAP_LG_W] = act[CFG_OFS+CFG_WRAP_LG_LSB+:WRAP_LG_W];
      assign rg_cs_size_lg[cs*SIZE_LG_W+:SIZE_LG_W] = act[CFG_OFS+CFG_SIZE_LG_LSB+:SIZE_LG_W];
      assign rg_cs_page_lg[cs*PAGE_LG_W+:PAGE_LG_W] = act[CFG_OFS+CFG_PAGE_LG_LSB+:PAGE_LG_W];
      assign rg_cs_cs_max[cs*CS_MAX_W+:CS_MAX_W] = act[TIM_OFS+TIM_CS_MAX_LSB+:CS_MAX_W];
      assign rg_cs_hmin[cs*CS_HMIN_W+:CS_HMIN_W] = act[TIM_OFS+TIM_HMIN_LSB+:CS_HMIN_W];
      assign rg_cs_timeout[cs*TIMEOUT_W+:TIMEOUT_W] = act[TIM_OFS+TIM_TIMEOUT_LSB+:TIMEOUT_W];
      assign rg_cs_wake_pulse[cs*WAKE_PULSE_W+:WAKE_PULSE_W] = act[WAKE_PULSE_OFS+:WAKE_PULSE_W];
      assign rg_cs_wake_time[cs*WAKE_TIME_W+:WAKE_TIME_W] = act[WAKE_TIME_OFS+:WAKE_TIME_W];
      assign rg_cs_strobe[cs*STROBE_W+:STROBE_W] = strobe_word[STROBE_W-1:0];
      assign rg_cs_valid[cs] = strobe_word[STROBE_VALID];
      assign rg_active_map[cs*MAP_W+:MAP_W] = {
        rg_cs_base[cs*BASE_W+:BASE_W], rg_cs_size_lg[cs*SIZE_LG_W+:SIZE_LG_W], rg_cs_en[cs]
      };
    end
  endgenerate

  // COMMIT AND MAINTENANCE OPS
  wire [NUM_CS-1:0] rg_pending;
  wire [NUM_CS-1:0] rg_send;
  wire [NUM_CS-1:0] rg_refused;
  wire [CS_IDX_W-1:0] rg_mnt_cs;
  wire [OP_KIND_W-1:0] rg_mnt_kind;
  wire [TMPL_IDX_W-1:0] rg_mnt_tmpl;
  wire rg_mnt_busy;

  reg [APB_DATA_W-1:0] rg_mnt_word;
  always @(*) begin
    rg_mnt_word = {APB_DATA_W{1'b0}};
    rg_mnt_word[MNT_CS_LSB+:CS_IDX_W] = rg_mnt_cs;
    rg_mnt_word[MNT_KIND_LSB+:OP_KIND_W] = rg_mnt_kind;
    rg_mnt_word[MNT_TMPL_LSB+:TMPL_IDX_W] = rg_mnt_tmpl;
    rg_mnt_word[MNT_BUSY] = rg_mnt_busy;
  end

  wire [CS_IDX_W-1:0] rg_mnt_next_cs = pstrb[0] ? pwdata[MNT_CS_LSB+:CS_IDX_W] : rg_mnt_cs;
  wire [OP_KIND_W-1:0] rg_mnt_next_kind = pstrb[0] ? pwdata[MNT_KIND_LSB+:OP_KIND_W] : rg_mnt_kind;
  wire [TMPL_IDX_W-1:0] rg_mnt_next_tmpl = pstrb[1] ? pwdata[MNT_TMPL_LSB+:TMPL_IDX_W] :
      rg_mnt_tmpl;
  wire rg_mnt_kind_ok = (rg_mnt_next_kind == OP_REG) | (rg_mnt_next_kind == OP_WAKE);

  // An enabled CS may have traffic queued, so its device is reconfigured through a
  // commit, which drains first. A pending commit counts as enabled, because it can
  // apply between the setup and access phases of this write.
  wire rg_mnt_cs_open = ~rg_cs_en[rg_mnt_next_cs] & ~rg_pending[rg_mnt_next_cs];

  // An MNT write while busy, naming another op kind, or for an enabled CS is refused
  wire rg_mnt_refuse = rg_sel_mnt & (rg_mnt_busy | ((|pstrb) & ~(rg_mnt_kind_ok & rg_mnt_cs_open)));
  wire rg_mnt_start = rg_wr & rg_sel_mnt & ~rg_wr_err_q & (|pstrb);
  wire rg_commit_wr = rg_wr & rg_sel_commit & pstrb[0];

  els_regs_commit u_commit (
      .clk          (clk),
      .rst_n        (rst_n),
      .cm_wr_en     (rg_commit_wr),
      .cm_wr_cs     (pwdata[COMMIT_CS_LSB+:NUM_CS]),
      .cm_wr_send   (pwdata[COMMIT_SEND_LSB+:NUM_CS] & {NUM_CS{pstrb[1]}}),
      .cm_pending   (rg_pending),
      .cm_send      (rg_send),
      .cs_shadow_cfg(rg_shadow_cfg),
      .cs_active_map(rg_active_map),
      .cm_apply     (rg_apply),
      .cm_apply_cfg (rg_apply_cfg),
      .cm_refused   (rg_refused),
      .cm_remap     (rg_xip_flush),
      .mn_wr_en     (rg_mnt_start),
      .mn_wr_cs     (rg_mnt_next_cs),
      .mn_wr_kind   (rg_mnt_next_kind),
      .mn_wr_tmpl   (rg_mnt_next_tmpl),
      .mn_cs        (rg_mnt_cs),
      .mn_kind      (rg_mnt_kind),
      .mn_tmpl      (rg_mnt_tmpl),
      .mn_busy      (rg_mnt_busy),
      .rg_hold      (rg_hold),
      .ch_idle      (ch_idle),
      .rg_mt_valid  (rg_mt_valid),
      .ch_mt_ready  (ch_mt_ready),
      .rg_mt_kind   (rg_mt_kind),
      .rg_mt_cs     (rg_mt_cs),
      .rg_mt_tmpl   (rg_mt_tmpl),
      .ch_mt_done   (ch_mt_done)
  );

  // TEMPLATE TABLE
  wire [APB_DATA_W-1:0] rg_tt_rd_data;

  els_tmpl u_tmpl (
      .clk        (clk),
      .rst_n      (rst_n),
      .tt_wr_en   (rg_wr & rg_in_tmpl),
      .tt_wr_word (rg_addr_tt_word),
      .tt_wr_data (pwdata),
      .tt_wr_strb (pstrb),
      .tt_rd_word (rg_addr_tt_word),
      .tt_rd_data (rg_tt_rd_data),
      .ch_tt_idx  (ch_tt_idx),
      .rg_tt_entry(rg_tt_entry)
  );

  // ERROR STATUS, SET WINS OVER CLEAR
  wire [ERR_W-1:0] rg_err_set = {rg_refused, ch_timeout_evt};
  wire [ERR_W-1:0] rg_err_clr = (rg_wr & rg_sel_err) ? (pwdata[ERR_W-1:0] & rg_lanes[ERR_W-1:0]) :
      {ERR_W{1'b0}};
  wire [ERR_W-1:0] rg_irq_status = rg_err_q & rg_irq_en_q[ERR_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_err_q <= {ERR_W{1'b0}};
      rg_irq_q <= 1'b0;
    end else begin
      rg_err_q <= (rg_err_q & ~rg_err_clr) | rg_err_set;
      rg_irq_q <= |rg_irq_status;
    end
  end

  // GLOBAL REGISTER WRITES
  integer word;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_ctrl_q <= RST_CTRL;
      rg_sched_q <= RST_SCHED;
      rg_irq_en_q <= 32'h0000_0000;
      rg_ch0_q <= RST_CH;
      rg_ch1_q <= RST_CH;
      rg_pattern_q <= {(PATTERN_WORDS * APB_DATA_W) {1'b0}};
    end else if (rg_wr) begin
      if (rg_sel_ctrl) rg_ctrl_q <= merge(rg_ctrl_q, pwdata, rg_lanes, MASK_CTRL);
      if (rg_sel_sched) rg_sched_q <= merge(rg_sched_q, pwdata, rg_lanes, MASK_SCHED);
      if (rg_sel_irq_en) rg_irq_en_q <= merge(rg_irq_en_q, pwdata, rg_lanes, MASK_IRQ_EN);
      if (rg_sel_ch0) rg_ch0_q <= merge(rg_ch0_q, pwdata, rg_lanes, MASK_CH);
      if (rg_sel_ch1) rg_ch1_q <= merge(rg_ch1_q, pwdata, rg_lanes, MASK_CH);
      for (word = 0; word < PATTERN_WORDS; word = word + 1) begin
        if (rg_sel_pattern && (rg_addr[3:2] == word[1:0])) begin
          rg_pattern_q[word*APB_DATA_W+:APB_DATA_W] <=
              merge(rg_pattern_q[word*APB_DATA_W+:APB_DATA_W], pwdata, rg_lanes, 32'hFFFF_FFFF);
        end
      end
    end
  end

  // READ MULTIPLEXER
  reg [APB_DATA_W-1:0] rg_rd_mux;
  always @(*) begin
    rg_rd_mux = {APB_DATA_W{1'b0}};
    if (rg_in_cs) begin
      rg_rd_mux = rg_cs_rd_data[rg_addr_cs*APB_DATA_W+:APB_DATA_W];
    end else if (rg_in_tmpl) begin
      rg_rd_mux = rg_tt_rd_data;
    end else if (rg_sel_pattern) begin
      rg_rd_mux = rg_pattern_q[rg_addr[3:2]*APB_DATA_W+:APB_DATA_W];
    end else if (rg_sel_id) begin
      rg_rd_mux = ID_VALUE;
    end else if (rg_sel_ctrl) begin
      rg_rd_mux = rg_ctrl_q;
    end else if (rg_sel_sched) begin
      rg_rd_mux = rg_sched_q;
    end else if (rg_sel_commit) begin
      rg_rd_mux[COMMIT_CS_LSB+:NUM_CS]   = rg_pending;
      rg_rd_mux[COMMIT_SEND_LSB+:NUM_CS] = rg_send;
    end else if (rg_sel_status) begin
      rg_rd_mux[STATUS_IDLE_LSB+:NUM_CH] = ch_idle;
      rg_rd_mux[STATUS_MNT_BUSY] = rg_mnt_busy;
    end else if (rg_sel_err) begin
      rg_rd_mux[ERR_W-1:0] = rg_err_q;
    end else if (rg_sel_irq_en) begin
      rg_rd_mux = rg_irq_en_q;
    end else if (rg_sel_irq) begin
      rg_rd_mux[ERR_W-1:0] = rg_irq_status;
    end else if (rg_sel_mnt) begin
      rg_rd_mux = rg_mnt_word;
    end else if (rg_sel_ch0) begin
      rg_rd_mux = rg_ch0_q;
    end else if (rg_sel_ch1) begin
      rg_rd_mux = rg_ch1_q;
    end
  end

  // READ DATA, ONE WAIT STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_rd_done_q <= 1'b0;
      rg_prdata_q  <= {APB_DATA_W{1'b0}};
      rg_rd_err_q  <= 1'b0;
    end else begin
      rg_rd_done_q <= rg_rd_start;
      if (rg_rd_start) begin
        rg_prdata_q <= rg_mapped ? rg_rd_mux : {APB_DATA_W{1'b0}};
        rg_rd_err_q <= ~rg_mapped;
      end
    end
  end

  // Address and data are stable from the setup phase, so the write error is
  // decided there and PSLVERR leaves a flop in the access phase.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_wr_err_q <= 1'b0;
    end else if (rg_setup) begin
      rg_wr_err_q <= ~rg_mapped | rg_mnt_refuse;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_live_q <= 1'b0;
    end else begin
      rg_live_q <= 1'b1;
    end
  end

  // APB OUTPUTS
  assign prdata = rg_prdata_q;
  assign pready = (pwrite & rg_live_q) | rg_rd_done_q;
  assign pslverr = pwrite ? (rg_access & rg_wr_err_q) : (rg_rd_done_q & rg_rd_err_q);
  assign irq = rg_irq_q;

  // GLOBAL SETTINGS
  assign rg_pf_depth = rg_ctrl_q[CTRL_PF_DEPTH_LSB+:PF_DEPTH_W];
  assign rg_wr_age = rg_sched_q[SCHED_WR_AGE_LSB+:AGE_W];
  assign rg_wr_wmark = rg_sched_q[SCHED_WMARK_LSB+:QUEUE_CNT_W];
  assign rg_ch_rxdly = {rg_ch1_q[CH_RXDLY_LSB+:RXDLY_W], rg_ch0_q[CH_RXDLY_LSB+:RXDLY_W]};
  assign rg_pattern = rg_pattern_q;

endmodule
