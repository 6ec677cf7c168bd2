// Edge of every DQ on one side of the trained strobe, from repeated reads at each swept offset.
module els_train_side (
    clk,
    rst_n,
    sd_init,
    sd_take,
    sd_first,
    sd_last,
    sd_index,
    sd_pass,
    sd_edge,
    sd_all_done
);

  `include "els_defs.vh"

  parameter integer INDEX_W = 3;  // offsets counted from the start of the sweep

  localparam integer EDGE_W = INDEX_W + 1;  // sum of two offsets, so the edge in half taps
  localparam integer INDEX_BUS_W = DQ_BITS * INDEX_W;
  localparam integer EDGE_BUS_W = DQ_BITS * EDGE_W;

  input wire clk;
  input wire rst_n;
  input wire sd_init;  // start a new sweep of this side
  input wire sd_take;  // result of a read of this side
  input wire sd_first;  // first read at this offset
  input wire sd_last;  // last read at this offset
  input wire [INDEX_W-1:0] sd_index;
  input wire [DQ_BITS-1:0] sd_pass;
  output wire [EDGE_BUS_W-1:0] sd_edge;  // last passing plus first failing offset, per DQ
  output wire sd_all_done;  // with this result every DQ has its edge

  integer i;

  reg [DQ_BITS-1:0] sd_all_pass_q;  // passed every read so far at this offset
  reg [DQ_BITS-1:0] sd_all_fail_q;
  reg [DQ_BITS-1:0] sd_seen_q;  // an offset passed every read
  reg [DQ_BITS-1:0] sd_done_q;
  reg [INDEX_BUS_W-1:0] sd_last_pass_q;
  reg [EDGE_BUS_W-1:0] sd_edge_q;

  // OFFSET OUTCOME
  wire [DQ_BITS-1:0] all_pass = (sd_first ? {DQ_BITS{1'b1}} : sd_all_pass_q) & sd_pass;
  wire [DQ_BITS-1:0] all_fail = (sd_first ? {DQ_BITS{1'b1}} : sd_all_fail_q) & ~sd_pass;
  wire eval = sd_take && sd_last;
  wire [DQ_BITS-1:0] pass_now = {DQ_BITS{eval}} & ~sd_done_q & all_pass;
  wire [DQ_BITS-1:0] edge_now = {DQ_BITS{eval}} & ~sd_done_q & all_fail & sd_seen_q;
  wire [DQ_BITS-1:0] done_next = sd_done_q | edge_now;

  // EDGE SUMS
  reg [EDGE_BUS_W-1:0] edge_sum;
  always @(*) begin
    for (i = 0; i < DQ_BITS; i = i + 1) begin
      edge_sum[i*EDGE_W+:EDGE_W] = {1'b0, sd_last_pass_q[i*INDEX_W+:INDEX_W]} + {1'b0, sd_index};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sd_all_pass_q <= {DQ_BITS{1'b0}};
      sd_all_fail_q <= {DQ_BITS{1'b0}};
      sd_seen_q <= {DQ_BITS{1'b0}};
      sd_done_q <= {DQ_BITS{1'b0}};
      sd_last_pass_q <= {INDEX_BUS_W{1'b0}};
      sd_edge_q <= {EDGE_BUS_W{1'b0}};
    end else if (sd_init) begin
      sd_seen_q <= {DQ_BITS{1'b0}};
      sd_done_q <= {DQ_BITS{1'b0}};
    end else if (sd_take) begin
      sd_all_pass_q <= all_pass;
      sd_all_fail_q <= all_fail;
      sd_seen_q <= sd_seen_q | pass_now;
      sd_done_q <= done_next;
      for (i = 0; i < DQ_BITS; i = i + 1) begin
        if (pass_now[i]) begin
          sd_last_pass_q[i*INDEX_W+:INDEX_W] <= sd_index;
        end
        if (edge_now[i]) begin
          sd_edge_q[i*EDGE_W+:EDGE_W] <= edge_sum[i*EDGE_W+:EDGE_W];
        end
      end
    end
  end

  // OUTPUTS
  assign sd_edge = sd_edge_q;
  assign sd_all_done = &done_next;

endmodule
