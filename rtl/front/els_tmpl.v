// Template table: 16 entries of 128 bits, written by APB and read by both channels.
module els_tmpl (
    clk,
    rst_n,
    tt_wr_en,
    tt_wr_word,
    tt_wr_data,
    tt_wr_strb,
    tt_rd_word,
    tt_rd_data,
    ch_tt_idx,
    rg_tt_entry
);

  `include "els_defs.vh"

  localparam integer WORDS_PER_ENTRY = TMPL_ENTRY_W / APB_DATA_W;
  localparam integer TT_WORDS = TMPL_ENTRIES * WORDS_PER_ENTRY;
  localparam integer TT_WORD_W = 6;  // entry index, then word in entry
  localparam integer TT_BITS = TMPL_ENTRIES * TMPL_ENTRY_W;

  input wire clk;
  input wire rst_n;

  // APB WORD ACCESS
  input wire tt_wr_en;
  input wire [TT_WORD_W-1:0] tt_wr_word;
  input wire [APB_DATA_W-1:0] tt_wr_data;
  input wire [3:0] tt_wr_strb;
  input wire [TT_WORD_W-1:0] tt_rd_word;
  output wire [APB_DATA_W-1:0] tt_rd_data;

  // CHANNEL READ PORTS
  input wire [NUM_CH*TMPL_IDX_W-1:0] ch_tt_idx;
  output wire [NUM_CH*TMPL_ENTRY_W-1:0] rg_tt_entry;

  // Word w of entry e sits at bits [128e+32w+31:128e+32w]
  reg [TT_BITS-1:0] tt_table_q;

  // STORAGE
  genvar word;
  genvar lane;
  generate
    for (word = 0; word < TT_WORDS; word = word + 1) begin : g_word
      for (lane = 0; lane < 4; lane = lane + 1) begin : g_lane
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            tt_table_q[word*APB_DATA_W+lane*8+:8] <= 8'h00;
          end else if (tt_wr_en && tt_wr_strb[lane] && (tt_wr_word == word)) begin
            tt_table_q[word*APB_DATA_W+lane*8+:8] <= tt_wr_data[lane*8+:8];
          end
        end
      end
    end
  endgenerate

  // APB READ, REGISTERED BY THE CALLER
  assign tt_rd_data = tt_table_q[tt_rd_word*APB_DATA_W+:APB_DATA_W];

  // CHANNEL READS, ONE CYCLE
  genvar ch;
  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_port
      reg [TMPL_ENTRY_W-1:0] entry_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          entry_q <= {TMPL_ENTRY_W{1'b0}};
        end else begin
          entry_q <= tt_table_q[ch_tt_idx[ch*TMPL_IDX_W+:TMPL_IDX_W]*TMPL_ENTRY_W+:TMPL_ENTRY_W];
        end
      end
      assign rg_tt_entry[ch*TMPL_ENTRY_W+:TMPL_ENTRY_W] = entry_q;
    end
  endgenerate

endmodule
