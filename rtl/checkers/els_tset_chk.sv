// Assertions for the stored training sets: hardware writes land whole and other sets stay put.
// Assertions sample the asynchronous reset on the clock, which is intended here
/* verilator lint_off SYNCASYNCNET */
module els_tset_chk (
    clk,
    rst_n,
    ts_wr_en,
    ts_wr_word,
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
  // The low bits pick the word inside a set, which these checks do not need
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [WORD_SEL_W-1:0] ts_wr_word;
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [NUM_CH-1:0] tr_ts_we;
  input logic [NUM_CH*LOCAL_IDX_W-1:0] tr_ts_idx;
  input logic [NUM_CH*TSET_W-1:0] tr_ts_wdata;
  input logic [NUM_CH*LOCAL_IDX_W-1:0] tr_ts_ridx;
  input logic [NUM_CH*TSET_W-1:0] ts_rdata;
  input logic [TSET_NUM*TSET_W-1:0] ts_sets_q;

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
