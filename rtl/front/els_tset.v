// Stored training sets, one per CS and CK ratio, written by APB and by each channel's training.
module els_tset (
    clk,
    rst_n,
    ts_wr_en,
    ts_wr_word,
    ts_wr_data,
    ts_wr_strb,
    ts_rd_word,
    ts_rd_data,
    tr_ts_we,
    tr_ts_idx,
    tr_ts_wdata,
    tr_ts_ridx,
    ts_rdata,
    ts_valid
);

  `include "els_defs.vh"
  `include "els_regmap.vh"

  localparam integer WORD_IN_SET_W = 3;
  localparam integer WORD_SEL_W = TSET_IDX_W + WORD_IN_SET_W;  // set index, then word in set
  localparam integer SET_W = TSET_WORDS * APB_DATA_W;
  localparam integer LOCAL_IDX_W = 2;  // {local cs, ratio}
  localparam integer SETS_PER_CH = TSET_NUM / NUM_CH;
  localparam integer DESKEW_LO_W = 30;
  localparam integer DESKEW_HI_W = 10;
  localparam integer ALIGN_W = TEMP_W;

  // WRITABLE BITS OF THE WORDS, THE LAST TWO RESERVED
  localparam [31:0] MASK_WORD0 = 32'h8003_FFFF;
  localparam [31:0] MASK_WORD1 = 32'h3FFF_FFFF;
  localparam [31:0] MASK_WORD2 = 32'h00FF_03FF;
  localparam [31:0] MASK_WORD3 = 32'h01FF_00FF;
  localparam [31:0] MASK_WORD4 = 32'h8FFF_0FFF;
  localparam [31:0] MASK_WORD5 = 32'hFFFF_01FF;
  localparam [31:0] MASK_RESERVED = 32'h0000_0000;

  input wire clk;
  input wire rst_n;

  // APB WORD ACCESS
  input wire ts_wr_en;
  input wire [WORD_SEL_W-1:0] ts_wr_word;
  input wire [APB_DATA_W-1:0] ts_wr_data;
  input wire [3:0] ts_wr_strb;
  input wire [WORD_SEL_W-1:0] ts_rd_word;
  output wire [APB_DATA_W-1:0] ts_rd_data;

  // CHANNEL PORTS
  input wire [NUM_CH-1:0] tr_ts_we;
  input wire [NUM_CH*LOCAL_IDX_W-1:0] tr_ts_idx;
  input wire [NUM_CH*TSET_W-1:0] tr_ts_wdata;
  input wire [NUM_CH*LOCAL_IDX_W-1:0] tr_ts_ridx;
  output wire [NUM_CH*TSET_W-1:0] ts_rdata;
  output wire [TSET_NUM-1:0] ts_valid;

  reg [TSET_NUM*TSET_W-1:0] ts_sets_q;

  // RECORD TO REGISTER WORDS
  function [SET_W-1:0] to_words;
    input [TSET_W-1:0] rec;
    reg [APB_DATA_W-1:0] word0;
    reg [APB_DATA_W-1:0] word1;
    reg [APB_DATA_W-1:0] word2;
    reg [APB_DATA_W-1:0] word3;
    reg [APB_DATA_W-1:0] word4;
    reg [APB_DATA_W-1:0] word5;
    begin
      word0 = {APB_DATA_W{1'b0}};
      word0[STROBE_W-1:0] = rec[TS_STROBE_LSB+:STROBE_W];
      word0[TSW_ALIGN_LSB+:ALIGN_W] = rec[TS_ALIGN_LSB+:ALIGN_W];
      word0[TSW_VALID] = rec[TS_VALID];
      word1 = {APB_DATA_W{1'b0}};
      word1[DESKEW_LO_W-1:0] = rec[TS_DESKEW_LSB+:DESKEW_LO_W];
      word2 = {APB_DATA_W{1'b0}};
      word2[DESKEW_HI_W-1:0] = rec[TS_DESKEW_LSB+DESKEW_LO_W+:DESKEW_HI_W];
      word2[TSW_EARLY_LSB+:EYE_W] = rec[TS_EARLY_LSB+:EYE_W];
      word3 = {APB_DATA_W{1'b0}};
      word3[EYE_W-1:0] = rec[TS_LATE_LSB+:EYE_W];
      word3[TSW_DRIFT_LSB+:DRIFT_W] = rec[TS_DRIFT_LSB+:DRIFT_W];
      word4 = {APB_DATA_W{1'b0}};
      word4[TSW_KREF_E_LSB+:KREF_W] = rec[TS_KREF_E_LSB+:KREF_W];
      word4[TSW_KREF_L_LSB+:KREF_W] = rec[TS_KREF_L_LSB+:KREF_W];
      word4[TSW_REF_OK] = rec[TS_REF_OK];
      word5 = {APB_DATA_W{1'b0}};
      word5[TSW_FRAC_LSB+:FRAC_W] = rec[TS_FRAC_LSB+:FRAC_W];
      word5[TSW_WIDTH_LSB+:TRK_WIDTH_W] = rec[TS_WIDTH_LSB+:TRK_WIDTH_W];
      to_words = {{(2 * APB_DATA_W) {1'b0}}, word5, word4, word3, word2, word1, word0};
    end
  endfunction

  // REGISTER WORDS TO RECORD
  function [TSET_W-1:0] to_record;
    input [SET_W-1:0] words;
    begin
      to_record = {TSET_W{1'b0}};
      to_record[TS_STROBE_LSB+:STROBE_W] = words[0+:STROBE_W];
      to_record[TS_ALIGN_LSB+:ALIGN_W] = words[TSW_ALIGN_LSB+:ALIGN_W];
      to_record[TS_VALID] = words[TSW_VALID];
      to_record[TS_DESKEW_LSB+:DESKEW_LO_W] = words[APB_DATA_W+:DESKEW_LO_W];
      to_record[TS_DESKEW_LSB+DESKEW_LO_W+:DESKEW_HI_W] = words[2*APB_DATA_W+:DESKEW_HI_W];
      to_record[TS_EARLY_LSB+:EYE_W] = words[2*APB_DATA_W+TSW_EARLY_LSB+:EYE_W];
      to_record[TS_LATE_LSB+:EYE_W] = words[3*APB_DATA_W+:EYE_W];
      to_record[TS_DRIFT_LSB+:DRIFT_W] = words[3*APB_DATA_W+TSW_DRIFT_LSB+:DRIFT_W];
      to_record[TS_KREF_E_LSB+:KREF_W] = words[4*APB_DATA_W+TSW_KREF_E_LSB+:KREF_W];
      to_record[TS_KREF_L_LSB+:KREF_W] = words[4*APB_DATA_W+TSW_KREF_L_LSB+:KREF_W];
      to_record[TS_REF_OK] = words[4*APB_DATA_W+TSW_REF_OK];
      to_record[TS_FRAC_LSB+:FRAC_W] = words[5*APB_DATA_W+TSW_FRAC_LSB+:FRAC_W];
      to_record[TS_WIDTH_LSB+:TRK_WIDTH_W] = words[5*APB_DATA_W+TSW_WIDTH_LSB+:TRK_WIDTH_W];
    end
  endfunction

  wire [APB_DATA_W-1:0] ts_lanes = {
    {8{ts_wr_strb[3]}}, {8{ts_wr_strb[2]}}, {8{ts_wr_strb[1]}}, {8{ts_wr_strb[0]}}
  };
  wire [SET_W-1:0] ts_masks = {
    MASK_RESERVED,
    MASK_RESERVED,
    MASK_WORD5,
    MASK_WORD4,
    MASK_WORD3,
    MASK_WORD2,
    MASK_WORD1,
    MASK_WORD0
  };

  // STORAGE
  genvar set;
  generate
    for (set = 0; set < TSET_NUM; set = set + 1) begin : g_set
      localparam integer CH = set / SETS_PER_CH;
      localparam integer LOCAL_INT = set % SETS_PER_CH;
      localparam [LOCAL_IDX_W-1:0] LOCAL = LOCAL_INT[LOCAL_IDX_W-1:0];

      wire [TSET_W-1:0] rec = ts_sets_q[set*TSET_W+:TSET_W];
      wire [SET_W-1:0] words = to_words(rec);
      wire [WORD_IN_SET_W-1:0] word_sel = ts_wr_word[WORD_IN_SET_W-1:0];
      wire [APB_DATA_W-1:0] lanes = ts_lanes & ts_masks[word_sel*APB_DATA_W+:APB_DATA_W];
      wire [APB_DATA_W-1:0] old_word = words[word_sel*APB_DATA_W+:APB_DATA_W];
      wire [APB_DATA_W-1:0] new_word = (old_word & ~lanes) | (ts_wr_data & lanes);
      wire apb_hit = ts_wr_en & (ts_wr_word[WORD_SEL_W-1:WORD_IN_SET_W] == set);
      wire hw_hit = tr_ts_we[CH] & (tr_ts_idx[CH*LOCAL_IDX_W+:LOCAL_IDX_W] == LOCAL);

      assign ts_valid[set] = rec[TS_VALID];

      reg [SET_W-1:0] merged;
      always @(*) begin
        merged = words;
        merged[word_sel*APB_DATA_W+:APB_DATA_W] = new_word;
      end

      // The hardware's write wins a same-cycle clash, because it follows a measurement
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ts_sets_q[set*TSET_W+:TSET_W] <= {TSET_W{1'b0}};
        end else if (hw_hit) begin
          ts_sets_q[set*TSET_W+:TSET_W] <= tr_ts_wdata[CH*TSET_W+:TSET_W];
        end else if (apb_hit) begin
          ts_sets_q[set*TSET_W+:TSET_W] <= to_record(merged);
        end
      end
    end
  endgenerate

  // APB READ, REGISTERED BY THE CALLER
  wire [TSET_W-1:0] ts_rd_rec = ts_sets_q[ts_rd_word[WORD_SEL_W-1:WORD_IN_SET_W]*TSET_W+:TSET_W];
  wire [ SET_W-1:0] ts_rd_words = to_words(ts_rd_rec);
  assign ts_rd_data = ts_rd_words[ts_rd_word[WORD_IN_SET_W-1:0]*APB_DATA_W+:APB_DATA_W];

  // CHANNEL READS
  // The read data is registered, so a channel sees its set one cycle after it sets the index.
  // A switch holds the index from its start through the apply and the write-back.
  reg [NUM_CH*TSET_W-1:0] ts_rdata_q;

  genvar ch;
  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_port
      wire [TSET_IDX_W-1:0] index = {
        ch[TSET_IDX_W-LOCAL_IDX_W-1:0], tr_ts_ridx[ch*LOCAL_IDX_W+:LOCAL_IDX_W]
      };

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ts_rdata_q[ch*TSET_W+:TSET_W] <= {TSET_W{1'b0}};
        end else begin
          ts_rdata_q[ch*TSET_W+:TSET_W] <= ts_sets_q[index*TSET_W+:TSET_W];
        end
      end
    end
  endgenerate

  assign ts_rdata = ts_rdata_q;

endmodule
