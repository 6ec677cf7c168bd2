// Table regions of the register block: template table, stored training sets and tracker registers.
module els_regs_tab (
    clk,
    rst_n,
    tb_wr_en,
    tb_addr,
    tb_wr_data,
    tb_wr_strb,
    tb_hit,
    tb_rd_addr,
    tb_rd_hit,
    tb_rd_data,
    ch_tt_idx,
    rg_tt_entry,
    tr_ts_we,
    tr_ts_idx,
    tr_ts_wdata,
    tr_ts_ridx,
    ts_rdata,
    ts_valid,
    rg_trk_period,
    rg_trk_starve,
    rg_trk_min_eye,
    rg_trk_auto,
    rg_trk_en,
    rg_trk_acq_shift,
    rg_trk_pos_shift,
    rg_trk_rate_shift,
    rg_trk_width_shift,
    rg_trk_acq_len,
    rg_trk_acq_pos_shift,
    rg_trk_acq_thresh,
    rg_trk_acq_run,
    rg_trk_acq_settle,
    rg_trk_acq_starve,
    rg_trk_sleep_cap,
    rg_allow_share,
    dt_strobe,
    dt_tracked,
    dt_early,
    dt_late,
    dt_pending,
    dt_drift,
    dt_probes,
    dt_fails,
    dt_starved,
    dt_rate,
    dt_kref_e,
    dt_kref_l,
    dt_kref_ok,
    dt_offset,
    dt_acq,
    ma_allow_level
);

  `include "els_defs.vh"
  `include "els_regmap.vh"

  localparam integer TT_WORD_W = 6;
  localparam integer TSET_WORD_W = 6;
  localparam integer TRK_WORD_W = 6;

  input wire clk;
  input wire rst_n;

  // APB ACCESS
  input wire tb_wr_en;  // access phase of a write, out of reset
  input wire [APB_ADDR_W-1:2] tb_addr;  // word address
  input wire [APB_DATA_W-1:0] tb_wr_data;
  input wire [3:0] tb_wr_strb;
  output wire tb_hit;
  input wire [APB_ADDR_W-1:2] tb_rd_addr;  // word address held from the setup phase
  output wire tb_rd_hit;
  output reg [APB_DATA_W-1:0] tb_rd_data;

  // TEMPLATE READS, ENTRY ONE CYCLE AFTER THE INDEX
  input wire [NUM_CH*TMPL_IDX_W-1:0] ch_tt_idx;
  output wire [NUM_CH*TMPL_ENTRY_W-1:0] rg_tt_entry;

  // STORED SETS, PORTS PER CHANNEL
  input wire [NUM_CH-1:0] tr_ts_we;
  input wire [NUM_CH*2-1:0] tr_ts_idx;
  input wire [NUM_CH*TSET_W-1:0] tr_ts_wdata;
  input wire [NUM_CH*2-1:0] tr_ts_ridx;
  output wire [NUM_CH*TSET_W-1:0] ts_rdata;
  output wire [TSET_NUM-1:0] ts_valid;

  // TRACKER SETTINGS AND STATE PER CS
  output wire [NUM_CS*TRK_PERIOD_W-1:0] rg_trk_period;
  output wire [NUM_CS*TRK_STARVE_W-1:0] rg_trk_starve;
  output wire [NUM_CS*EYE_W-1:0] rg_trk_min_eye;
  output wire [NUM_CS-1:0] rg_trk_auto;
  output wire [NUM_CS-1:0] rg_trk_en;
  output wire [NUM_CS*TRK_ACQ_SHIFT_W-1:0] rg_trk_acq_shift;
  output wire [NUM_CS*TRK_POS_SHIFT_W-1:0] rg_trk_pos_shift;
  output wire [NUM_CS*TRK_RATE_SHIFT_W-1:0] rg_trk_rate_shift;
  output wire [NUM_CS*TRK_WIDTH_SHIFT_W-1:0] rg_trk_width_shift;
  output wire [NUM_CS*TRK_ACQ_LEN_W-1:0] rg_trk_acq_len;
  output wire [NUM_CS*TRK_POS_SHIFT_W-1:0] rg_trk_acq_pos_shift;
  output wire [NUM_CS*TRK_ACQ_THRESH_W-1:0] rg_trk_acq_thresh;
  output wire [NUM_CS*TRK_ACQ_RUN_W-1:0] rg_trk_acq_run;
  output wire [NUM_CS*TRK_ACQ_SETTLE_W-1:0] rg_trk_acq_settle;
  output wire [NUM_CS*TRK_ACQ_STARVE_W-1:0] rg_trk_acq_starve;
  output wire [NUM_CS*TRK_SLEEP_CAP_W-1:0] rg_trk_sleep_cap;
  output wire [NUM_CH*ALLOW_SHARE_W-1:0] rg_allow_share;
  input wire [NUM_CS*STROBE_W-1:0] dt_strobe;
  input wire [NUM_CS-1:0] dt_tracked;
  input wire [NUM_CS*EYE_W-1:0] dt_early;
  input wire [NUM_CS*EYE_W-1:0] dt_late;
  input wire [NUM_CS*PRED_W-1:0] dt_pending;
  input wire [NUM_CS*DRIFT_W-1:0] dt_drift;
  input wire [NUM_CS*TRK_CNT_W-1:0] dt_probes;
  input wire [NUM_CS*TRK_CNT_W-1:0] dt_fails;
  input wire [NUM_CS*TRK_CNT_W-1:0] dt_starved;
  input wire [NUM_CS*TRK_RATE_W-1:0] dt_rate;
  input wire [NUM_CS*EDGE_FX_W-1:0] dt_kref_e;
  input wire [NUM_CS*EDGE_FX_W-1:0] dt_kref_l;
  input wire [NUM_CS*2-1:0] dt_kref_ok;
  input wire [NUM_CS*TRKE_OFFSET_W-1:0] dt_offset;
  input wire [NUM_CS-1:0] dt_acq;
  input wire [NUM_CH*ALLOW_LEVEL_W-1:0] ma_allow_level;

  // ADDRESS DECODE
  wire [TT_WORD_W-1:0] tb_tt_word = tb_addr[7:2];
  wire [TSET_WORD_W-1:0] tb_ts_word = tb_addr[7:2];
  wire [TRK_WORD_W-1:0] tb_trk_word = tb_addr[7:2];
  wire tb_in_tmpl = (tb_addr[APB_ADDR_W-1:8] == REG_TMPL_BASE[APB_ADDR_W-1:8]);
  wire tb_in_tset = (tb_addr[APB_ADDR_W-1:8] == REG_TSET_BASE[APB_ADDR_W-1:8]);
  wire tb_in_trk = (tb_addr[APB_ADDR_W-1:8] == REG_TRK_BASE[APB_ADDR_W-1:8]) &
      (tb_addr[7:2] < REG_TRK_END[7:2]);
  assign tb_hit = tb_in_tmpl | tb_in_tset | tb_in_trk;

  // READ DECODE
  wire [TT_WORD_W-1:0] tb_rd_tt_word = tb_rd_addr[7:2];
  wire [TSET_WORD_W-1:0] tb_rd_ts_word = tb_rd_addr[7:2];
  wire [TRK_WORD_W-1:0] tb_rd_trk_word = tb_rd_addr[7:2];
  wire tb_rd_in_tmpl = (tb_rd_addr[APB_ADDR_W-1:8] == REG_TMPL_BASE[APB_ADDR_W-1:8]);
  wire tb_rd_in_tset = (tb_rd_addr[APB_ADDR_W-1:8] == REG_TSET_BASE[APB_ADDR_W-1:8]);
  wire tb_rd_in_trk = (tb_rd_addr[APB_ADDR_W-1:8] == REG_TRK_BASE[APB_ADDR_W-1:8]) &
      (tb_rd_addr[7:2] < REG_TRK_END[7:2]);
  assign tb_rd_hit = tb_rd_in_tmpl | tb_rd_in_tset | tb_rd_in_trk;

  // TEMPLATE TABLE
  wire [APB_DATA_W-1:0] tb_tt_rd_data;

  els_tmpl u_tmpl (
      .clk        (clk),
      .rst_n      (rst_n),
      .tt_wr_en   (tb_wr_en & tb_in_tmpl),
      .tt_wr_word (tb_tt_word),
      .tt_wr_data (tb_wr_data),
      .tt_wr_strb (tb_wr_strb),
      .tt_rd_word (tb_rd_tt_word),
      .tt_rd_data (tb_tt_rd_data),
      .ch_tt_idx  (ch_tt_idx),
      .rg_tt_entry(rg_tt_entry)
  );

  // STORED TRAINING SETS
  wire [APB_DATA_W-1:0] tb_ts_rd_data;

  els_tset u_tset (
      .clk        (clk),
      .rst_n      (rst_n),
      .ts_wr_en   (tb_wr_en & tb_in_tset),
      .ts_wr_word (tb_ts_word),
      .ts_wr_data (tb_wr_data),
      .ts_wr_strb (tb_wr_strb),
      .ts_rd_word (tb_rd_ts_word),
      .ts_rd_data (tb_ts_rd_data),
      .tr_ts_we   (tr_ts_we),
      .tr_ts_idx  (tr_ts_idx),
      .tr_ts_wdata(tr_ts_wdata),
      .tr_ts_ridx (tr_ts_ridx),
      .ts_rdata   (ts_rdata),
      .ts_valid   (ts_valid)
  );

  // TRACKER SETTINGS AND STATE
  wire [APB_DATA_W-1:0] tb_trk_rd_data;

  els_regs_trk u_trk (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tk_wr_en            (tb_wr_en & tb_in_trk),
      .tk_wr_addr          (tb_trk_word),
      .tk_wr_data          (tb_wr_data),
      .tk_wr_strb          (tb_wr_strb),
      .tk_rd_addr          (tb_rd_trk_word),
      .tk_rd_data          (tb_trk_rd_data),
      .rg_trk_period       (rg_trk_period),
      .rg_trk_starve       (rg_trk_starve),
      .rg_trk_min_eye      (rg_trk_min_eye),
      .rg_trk_auto         (rg_trk_auto),
      .rg_trk_en           (rg_trk_en),
      .rg_trk_acq_shift    (rg_trk_acq_shift),
      .rg_trk_pos_shift    (rg_trk_pos_shift),
      .rg_trk_rate_shift   (rg_trk_rate_shift),
      .rg_trk_width_shift  (rg_trk_width_shift),
      .rg_trk_acq_len      (rg_trk_acq_len),
      .rg_trk_acq_pos_shift(rg_trk_acq_pos_shift),
      .rg_trk_acq_thresh   (rg_trk_acq_thresh),
      .rg_trk_acq_run      (rg_trk_acq_run),
      .rg_trk_acq_settle   (rg_trk_acq_settle),
      .rg_trk_acq_starve   (rg_trk_acq_starve),
      .rg_trk_sleep_cap    (rg_trk_sleep_cap),
      .rg_allow_share      (rg_allow_share),
      .dt_strobe           (dt_strobe),
      .dt_tracked          (dt_tracked),
      .dt_early            (dt_early),
      .dt_late             (dt_late),
      .dt_pending          (dt_pending),
      .dt_drift            (dt_drift),
      .dt_probes           (dt_probes),
      .dt_fails            (dt_fails),
      .dt_starved          (dt_starved),
      .dt_rate             (dt_rate),
      .dt_kref_e           (dt_kref_e),
      .dt_kref_l           (dt_kref_l),
      .dt_kref_ok          (dt_kref_ok),
      .dt_offset           (dt_offset),
      .dt_acq              (dt_acq),
      .ma_allow_level      (ma_allow_level)
  );

  // READ MULTIPLEXER
  always @(*) begin
    if (tb_rd_in_tmpl) begin
      tb_rd_data = tb_tt_rd_data;
    end else if (tb_rd_in_tset) begin
      tb_rd_data = tb_ts_rd_data;
    end else begin
      tb_rd_data = tb_trk_rd_data;
    end
  end

endmodule
