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

  localparam integer SETS_PER_CH = TSET_NUM / NUM_CH;

  input logic clk;
  input logic rst_n;
  input logic ts_wr_en;
  // The low bits pick the word inside a set, which these checks do not need
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [4:0] ts_wr_word;
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [NUM_CH-1:0] tr_ts_we;
  input logic [NUM_CH*2-1:0] tr_ts_idx;
  input logic [NUM_CH*TSET_W-1:0] tr_ts_wdata;
  input logic [NUM_CH*2-1:0] tr_ts_ridx;
  input logic [NUM_CH*TSET_W-1:0] ts_rdata;
  input logic [TSET_NUM*TSET_W-1:0] ts_sets_q;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  genvar set;
  generate
    for (set = 0; set < TSET_NUM; set = set + 1) begin : g_set
      localparam int CH = set / SETS_PER_CH;
      localparam logic [1:0] LOCAL = 2'(set % SETS_PER_CH);
      wire hw_hit = tr_ts_we[CH] && (tr_ts_idx[CH*2+:2] == LOCAL);
      wire apb_hit = ts_wr_en && (ts_wr_word[4:2] == set);

      // HARDWARE WRITE LANDS WHOLE, ALSO AGAINST A SAME-CYCLE APB WRITE
      a_hw_write :
      assert property (hw_hit |=> ts_sets_q[set*TSET_W+:TSET_W] == $past(
          tr_ts_wdata[CH*TSET_W+:TSET_W]
      ));

      // AN UNADDRESSED SET KEEPS ITS VALUE
      a_untouched :
      assert property (!hw_hit && !apb_hit |=> $stable(ts_sets_q[set*TSET_W+:TSET_W]));

      c_clash :
      cover property (hw_hit && apb_hit);
    end
  endgenerate

  // CHANNEL READ PORTS SHOW THEIR OWN SETS
  genvar ch;
  generate
    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_port
      wire [2:0] index = {ch[0], tr_ts_ridx[ch*2+:2]};
      a_read :
      assert property (ts_rdata[ch*TSET_W+:TSET_W] == ts_sets_q[index*TSET_W+:TSET_W]);
    end
  endgenerate

endmodule

bind els_tset els_tset_chk u_chk (.*);
