// Assertions for the stored training sets: hardware writes land whole, APB words read and write their fields, and other sets stay put.
// Assertions sample the asynchronous reset on the clock, which is intended here
/* verilator lint_off SYNCASYNCNET */
module els_tset_chk (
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
    ts_sets_q
);

  `include "els_defs.vh"
  `include "els_regmap.vh"

  localparam integer SETS_PER_CH = TSET_NUM / NUM_CH;
  localparam integer LOCAL_IDX_W = TSET_IDX_W - $clog2(NUM_CH);  // {local cs, ratio}
  localparam integer WORD_IN_SET_W = $clog2(REG_TSET_STRIDE / 4);
  localparam integer WORD_SEL_W = TSET_IDX_W + WORD_IN_SET_W;

  input logic clk;
  input logic rst_n;
  input logic ts_wr_en;
  input logic [WORD_SEL_W-1:0] ts_wr_word;
  input logic [APB_DATA_W-1:0] ts_wr_data;
  input logic [3:0] ts_wr_strb;
  input logic [WORD_SEL_W-1:0] ts_rd_word;
  input logic [APB_DATA_W-1:0] ts_rd_data;
  input logic [NUM_CH-1:0] tr_ts_we;
  input logic [NUM_CH*LOCAL_IDX_W-1:0] tr_ts_idx;
  input logic [NUM_CH*TSET_W-1:0] tr_ts_wdata;
  input logic [NUM_CH*LOCAL_IDX_W-1:0] tr_ts_ridx;
  input logic [NUM_CH*TSET_W-1:0] ts_rdata;
  input logic [TSET_NUM*TSET_W-1:0] ts_sets_q;

  localparam integer SET_WORDS = 1 << WORD_IN_SET_W;

  // REGISTER WORDS OF A RECORD, AS SPECIFIED
  function automatic logic [SET_WORDS*32-1:0] words_of(logic [TSET_W-1:0] rec);
    logic [SET_WORDS*32-1:0] words = '0;
    words[0+:8] = rec[TS_STROBE_LSB+:STROBE_W];
    words[8+:10] = rec[TS_ALIGN_LSB+:10];
    words[31] = rec[TS_VALID];
    words[32+:30] = rec[TS_DESKEW_LSB+:30];
    words[64+:10] = rec[TS_DESKEW_LSB+30+:10];
    words[64+16+:8] = rec[TS_EARLY_LSB+:EYE_W];
    words[96+:8] = rec[TS_LATE_LSB+:EYE_W];
    words[96+16+:9] = rec[TS_DRIFT_LSB+:DRIFT_W];
    words[128+:12] = rec[TS_KREF_E_LSB+:KREF_W];
    words[128+16+:12] = rec[TS_KREF_L_LSB+:KREF_W];
    words[128+31] = rec[TS_REF_OK];
    words[160+:9] = rec[TS_FRAC_LSB+:FRAC_W];
    words[160+16+:16] = rec[TS_WIDTH_LSB+:TRK_WIDTH_W];
    return words;
  endfunction

  // Every bit a word holds, so a write of all ones reads back as the mask
  localparam logic [SET_WORDS*32-1:0] WRITABLE = {
    32'h0,
    32'h0,
    32'hFFFF_01FF,
    32'h8FFF_0FFF,
    32'h01FF_00FF,
    32'h00FF_03FF,
    32'h3FFF_FFFF,
    32'h8003_FFFF
  };

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Coverage runs judge disable iff only at clock edges (Verilator), so a reset that comes and
  // goes between two edges is kept here until the next edge for the properties that span a cycle.
  logic settled_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) settled_q <= 1'b0;
    else settled_q <= 1'b1;
  end
  wire span_off = !rst_n || !settled_q;

  // PER-SET HITS
  // Under Verilator a name declared inside a generate loop shares its sampled value between the
  // iterations, so sampled terms are module-level vectors indexed by the set.
  logic [TSET_NUM-1:0] hw_hit;
  logic [TSET_NUM-1:0] apb_hit;
  logic [TSET_NUM*TSET_W-1:0] hw_data;
  always_comb begin
    for (int set = 0; set < TSET_NUM; set++) begin
      hw_hit[set] = tr_ts_we[set/SETS_PER_CH] &&
          tr_ts_idx[(set/SETS_PER_CH)*LOCAL_IDX_W+:LOCAL_IDX_W] == LOCAL_IDX_W'(set % SETS_PER_CH);
      apb_hit[set] = ts_wr_en && ts_wr_word[WORD_SEL_W-1:WORD_IN_SET_W] == TSET_IDX_W'(set);
      hw_data[set*TSET_W+:TSET_W] = tr_ts_wdata[(set/SETS_PER_CH)*TSET_W+:TSET_W];
    end
  end

  // APB WORDS
  // The expected words after an APB write are formed here for every set, and checked in the
  // next cycle when the hardware did not write the same set.
  logic [TSET_NUM*SET_WORDS*32-1:0] apb_expect;
  logic [TSET_NUM*SET_WORDS*32-1:0] set_words;
  wire [WORD_IN_SET_W-1:0] wr_index = ts_wr_word[WORD_IN_SET_W-1:0];
  wire [31:0] wr_lanes = {
    {8{ts_wr_strb[3]}}, {8{ts_wr_strb[2]}}, {8{ts_wr_strb[1]}}, {8{ts_wr_strb[0]}}
  };
  always_comb begin
    for (int set = 0; set < TSET_NUM; set++) begin
      automatic logic [SET_WORDS*32-1:0] words = words_of(ts_sets_q[set*TSET_W+:TSET_W]);
      automatic logic [31:0] mask = wr_lanes & WRITABLE[wr_index*32+:32];
      set_words[set*SET_WORDS*32+:SET_WORDS*32] = words;
      words[wr_index*32+:32] = (words[wr_index*32+:32] & ~mask) | (ts_wr_data & mask);
      apb_expect[set*SET_WORDS*32+:SET_WORDS*32] = words;
    end
  end

  wire [TSET_IDX_W-1:0] rd_set = ts_rd_word[WORD_SEL_W-1:WORD_IN_SET_W];
  wire [WORD_IN_SET_W-1:0] rd_index = ts_rd_word[WORD_IN_SET_W-1:0];

  a_apb_read :
  assert property (ts_rd_data == set_words[(int'(rd_set)*SET_WORDS+int'(rd_index))*32+:32]);
  a_reserved_zero :
  assert property (rd_index >= 3'd6 |-> ts_rd_data == '0);

  c_ref_word_read :
  cover property (rd_index == 3'd4 && ts_rd_data[31]);
  c_width_word_read :
  cover property (rd_index == 3'd5 && ts_rd_data[31:16] != '0);

  genvar set;
  generate
    for (set = 0; set < TSET_NUM; set = set + 1) begin : g_set
      // HARDWARE WRITE LANDS WHOLE, ALSO AGAINST A SAME-CYCLE APB WRITE
      a_hw_write :
      assert property (disable iff (span_off) hw_hit[set] |=>
                       ts_sets_q[set*TSET_W+:TSET_W] == $past(
          hw_data[set*TSET_W+:TSET_W]
      ));

      // AN UNADDRESSED SET KEEPS ITS VALUE
      a_untouched :
      assert property (disable iff (span_off) !hw_hit[set] && !apb_hit[set] |=> $stable(
          ts_sets_q[set*TSET_W+:TSET_W]
      ));

      c_clash :
      cover property (hw_hit[set] && apb_hit[set]);

      // AN APB WRITE CHANGES ONLY THE WRITABLE BITS OF ITS STROBED BYTES
      a_apb_write :
      assert property (disable iff (span_off) apb_hit[set] && !hw_hit[set] |=>
                       set_words[set*SET_WORDS*32+:SET_WORDS*32] == $past(
          apb_expect[set*SET_WORDS*32+:SET_WORDS*32]
      ));

      c_ref_write :
      cover property (apb_hit[set] && !hw_hit[set] && wr_index == 3'd4 && ts_wr_strb[3]);
    end
  endgenerate

  // RECORDS WRITTEN BY THE CHANNELS
  // The model keeps the last record the hardware wrote to each set. A firmware write that the
  // hardware does not override makes the set unknown to the model until the next hardware write.
  logic [TSET_NUM*TSET_W-1:0] model_rec_q;
  logic [TSET_NUM-1:0] model_known_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_rec_q   <= '0;
      model_known_q <= '0;
    end else begin
      for (int entry = 0; entry < TSET_NUM; entry++) begin
        if (hw_hit[entry]) begin
          model_rec_q[entry*TSET_W+:TSET_W] <= hw_data[entry*TSET_W+:TSET_W];
          model_known_q[entry] <= 1'b1;
        end else if (apb_hit[entry]) begin
          model_known_q[entry] <= 1'b0;
        end
      end
    end
  end

  // CHANNEL READ PORTS
  // A channel reads set 2*cs + ratio among its own CS, one cycle after it gives {cs, ratio}.
  logic [NUM_CH*TSET_W-1:0] read_expect_q;
  logic [NUM_CH-1:0] read_known_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_expect_q <= '0;
      read_known_q  <= '0;
    end else begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        automatic int entry = ch * SETS_PER_CH + int'(tr_ts_ridx[ch*LOCAL_IDX_W+:LOCAL_IDX_W]);
        read_expect_q[ch*TSET_W+:TSET_W] <= model_rec_q[entry*TSET_W+:TSET_W];
        read_known_q[ch] <= model_known_q[entry];
      end
    end
  end

  genvar ch;
  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_port
      a_read :
      assert property (disable iff (span_off) read_known_q[ch] |->
                       ts_rdata[ch*TSET_W+:TSET_W] == read_expect_q[ch*TSET_W+:TSET_W]);

      c_read_written :
      cover property (read_known_q[ch]);
    end
  endgenerate

endmodule

bind els_tset els_tset_chk u_chk (.*);
