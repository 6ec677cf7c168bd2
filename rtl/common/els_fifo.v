// Small synchronous FIFO in flops, first word visible at the output.
module els_fifo #(
    parameter DEPTH = 4,
    parameter ADDR_W = 2,
    parameter DATA_W = 8
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              push,
    input  wire [DATA_W-1:0] push_data,
    output wire              full,
    input  wire              pop,
    output wire [DATA_W-1:0] pop_data,
    output wire              empty,
    output wire [  ADDR_W:0] count
);

  localparam integer LAST_INT = DEPTH - 1;
  localparam [ADDR_W-1:0] LAST_PTR = LAST_INT[ADDR_W-1:0];
  localparam [ADDR_W:0] FULL_COUNT = DEPTH[ADDR_W:0];

  reg [DATA_W-1:0] mem_q[0:DEPTH-1];
  reg [ADDR_W-1:0] wr_ptr_q;
  reg [ADDR_W-1:0] rd_ptr_q;
  reg [  ADDR_W:0] count_q;

  wire do_push = push && !full;
  wire do_pop = pop && !empty;

  // POINTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {ADDR_W{1'b0}};
      rd_ptr_q <= {ADDR_W{1'b0}};
      count_q  <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (do_push) begin
        wr_ptr_q <= (wr_ptr_q == LAST_PTR) ? {ADDR_W{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (do_pop) begin
        rd_ptr_q <= (rd_ptr_q == LAST_PTR) ? {ADDR_W{1'b0}} : rd_ptr_q + 1'b1;
      end
      if (do_push && !do_pop) begin
        count_q <= count_q + 1'b1;
      end else if (do_pop && !do_push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // STORAGE
  always @(posedge clk) begin
    if (do_push) begin
      mem_q[wr_ptr_q] <= push_data;
    end
  end

  assign full = (count_q == FULL_COUNT);
  assign empty = (count_q == {(ADDR_W + 1) {1'b0}});
  assign count = count_q;
  assign pop_data = mem_q[rd_ptr_q];

endmodule
