// Step-1 search of one edge of every DQ window around the coarse passes of the strobe sweep.
module els_train_edge (
    clk,
    rst_n,
    eg_init,
    eg_coarse,
    eg_reach,
    eg_take,
    eg_code,
    eg_pass,
    eg_edge,
    eg_all_done
);

  `include "els_defs.vh"

  parameter integer LATE = 0;  // 0: early edge below the first pass, 1: late edge above the last

  localparam integer CODE_W = STROBE_W;
  localparam integer BUS_W = DQ_BITS * CODE_W;
  localparam integer SUM_W = CODE_W + 1;

  input wire clk;
  input wire rst_n;
  input wire eg_init;  // start again from the coarse edges
  input wire [BUS_W-1:0] eg_coarse;  // first (early) or last (late) coarse pass per DQ
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CODE_W-1:0] eg_reach;  // coarse step minus one, used by the early side only
  /* verilator lint_on UNUSEDSIGNAL */
  input wire eg_take;  // result of a step-1 read of this side
  input wire [CODE_W-1:0] eg_code;
  input wire [DQ_BITS-1:0] eg_pass;
  output wire [BUS_W-1:0] eg_edge;
  output wire eg_all_done;  // with this result every DQ has its edge

  integer i;
  integer m;

  reg [CODE_W-1:0] eg_edge_q[0:DQ_BITS-1];
  reg [DQ_BITS-1:0] eg_done_q;

  // PER-DQ RULE
  // The early side takes the first passing code within one coarse step below the first coarse
  // pass. The late side takes passing codes above the last coarse pass until the first failure.
  reg [DQ_BITS-1:0] done_next;
  reg [DQ_BITS-1:0] take_code;
  reg [CODE_W-1:0] coarse;
  reg [SUM_W-1:0] reach;
  always @(*) begin
    for (i = 0; i < DQ_BITS; i = i + 1) begin
      coarse = eg_coarse[i*CODE_W+:CODE_W];
      if (LATE != 0) begin
        reach = {SUM_W{1'b0}};
        done_next[i] = eg_done_q[i] || ((eg_code > coarse) && !eg_pass[i]);
        take_code[i] = !done_next[i] && (eg_code > coarse);
      end else begin
        reach = {1'b0, eg_code} + {1'b0, eg_reach};
        done_next[i] = eg_done_q[i] ||
            (eg_pass[i] && (eg_code < coarse) && (reach >= {1'b0, coarse}));
        take_code[i] = done_next[i] && !eg_done_q[i];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eg_done_q <= {DQ_BITS{1'b0}};
      for (m = 0; m < DQ_BITS; m = m + 1) begin
        eg_edge_q[m] <= {CODE_W{1'b0}};
      end
    end else if (eg_init) begin
      eg_done_q <= {DQ_BITS{1'b0}};
      for (m = 0; m < DQ_BITS; m = m + 1) begin
        eg_edge_q[m] <= eg_coarse[m*CODE_W+:CODE_W];
      end
    end else if (eg_take) begin
      eg_done_q <= done_next;
      for (m = 0; m < DQ_BITS; m = m + 1) begin
        if (take_code[m]) begin
          eg_edge_q[m] <= eg_code;
        end
      end
    end
  end

  // OUTPUTS
  genvar g;
  generate
    for (g = 0; g < DQ_BITS; g = g + 1) begin : g_edge
      assign eg_edge[g*CODE_W+:CODE_W] = eg_edge_q[g];
    end
  endgenerate

  assign eg_all_done = &done_next;

endmodule
