// Write path: write-buffer prefetch and per-period data bytes and RWDS masks.
module els_wrp (
    clk,
    rst_n,
    sq_wp_push,
    sq_desc_pos,
    sq_desc_len,
    sq_desc_last,
    sq_desc_wrap_lg,
    wp_op_full,
    sq_wp_take,
    wp_data,
    wp_mask,
    wp_ready,
    wp_idle,
    wb_rd_valid,
    wb_rd_data,
    wb_rd_strb,
    wp_pop
);

  `include "els_defs.vh"

  localparam integer POS_W = 8;  // low address bits, enough for the largest wrap
  localparam integer LEFT_W = LEN_W + 1;
  localparam integer OP_W = POS_W + LEN_W + 1 + WRAP_LG_W;
  localparam integer WORD_W = AXI_DATA_W + AXI_STRB_W;

  input wire clk;
  input wire rst_n;

  // OPS FROM THE SEQUENCER
  input wire sq_wp_push;
  input wire [POS_W-1:0] sq_desc_pos;
  input wire [LEN_W-1:0] sq_desc_len;
  input wire sq_desc_last;
  input wire [WRAP_LG_W-1:0] sq_desc_wrap_lg;
  output wire wp_op_full;

  // DATA PERIODS
  input wire sq_wp_take;
  output wire [PHY_DQ_W-1:0] wp_data;
  output wire [PHY_RWDS_W-1:0] wp_mask;
  output wire wp_ready;
  output wire wp_idle;

  // WRITE BUFFER HEAD
  input wire wb_rd_valid;
  input wire [AXI_DATA_W-1:0] wb_rd_data;
  input wire [AXI_STRB_W-1:0] wb_rd_strb;
  output wire wp_pop;

  // OP QUEUE
  wire op_empty;
  wire op_full;
  wire [OP_W-1:0] op_head;
  wire op_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the full and empty flags are used
  wire [2:0] op_count;
  /* verilator lint_on UNUSEDSIGNAL */

  els_fifo #(
      .DEPTH (4),
      .ADDR_W(2),
      .DATA_W(OP_W)
  ) u_op_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (sq_wp_push),
      .push_data({sq_desc_pos, sq_desc_len, sq_desc_last, sq_desc_wrap_lg}),
      .full     (op_full),
      .pop      (op_pop),
      .pop_data (op_head),
      .empty    (op_empty),
      .count    (op_count)
  );

  wire [POS_W-1:0] head_addr = op_head[OP_W-1-:POS_W];
  wire [LEN_W-1:0] head_len = op_head[WRAP_LG_W+1+:LEN_W];
  wire head_last = op_head[WRAP_LG_W];
  wire [WRAP_LG_W-1:0] head_wrap_lg = op_head[WRAP_LG_W-1:0];

  // PREFETCH WORDS
  wire word_empty;
  wire word_full;
  wire [WORD_W-1:0] word_head;
  wire word_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the full and empty flags are used
  wire [2:0] word_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wp_pop = wb_rd_valid && !word_full;

  els_fifo #(
      .DEPTH (4),
      .ADDR_W(2),
      .DATA_W(WORD_W)
  ) u_word_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (wp_pop),
      .push_data({wb_rd_strb, wb_rd_data}),
      .full     (word_full),
      .pop      (word_pop),
      .pop_data (word_head),
      .empty    (word_empty),
      .count    (word_count)
  );

  // CURRENT OP
  reg wp_active_q;
  reg [POS_W-1:0] wp_pos_q;  // address of the even byte of the next period
  reg [LEFT_W-1:0] wp_left_q;  // bytes from that even byte to the op end
  reg wp_first_q;
  reg wp_odd_q;
  reg wp_last_q;
  reg [2:0] wp_end_lane_q;
  reg [WRAP_LG_W-1:0] wp_wrap_lg_q;

  wire load = !wp_active_q && !op_empty;
  assign op_pop = load;

  wire [LEFT_W-1:0] head_left = {1'b0, head_len} + {{LEN_W{1'b0}}, head_addr[0]} + 1'b1;
  wire [2:0] head_end_lane = head_addr[2:0] + head_len[2:0] + 3'd1;

  wire [POS_W-1:0] wrap_mask = (wp_wrap_lg_q == {WRAP_LG_W{1'b0}}) ? {POS_W{1'b1}} :
      ~({POS_W{1'b1}} << wp_wrap_lg_q);
  wire [POS_W-1:0] pos_inc = wp_pos_q + {{(POS_W - 2) {1'b0}}, 2'd2};
  wire [POS_W-1:0] pos_next = (wp_pos_q & ~wrap_mask) | (pos_inc & wrap_mask);
  wire op_end = (wp_left_q <= 2);

  // A word leaves the prefetch queue once the next byte lies in another word
  assign word_pop = sq_wp_take &&
      (op_end ? (wp_last_q || (wp_end_lane_q == 3'd0)) : (pos_next[2:0] == 3'd0));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wp_active_q <= 1'b0;
      wp_pos_q <= {POS_W{1'b0}};
      wp_left_q <= {LEFT_W{1'b0}};
      wp_first_q <= 1'b0;
      wp_odd_q <= 1'b0;
      wp_last_q <= 1'b0;
      wp_end_lane_q <= 3'd0;
      wp_wrap_lg_q <= {WRAP_LG_W{1'b0}};
    end else if (load) begin
      wp_active_q <= 1'b1;
      wp_pos_q <= {head_addr[POS_W-1:1], 1'b0};
      wp_left_q <= head_left;
      wp_first_q <= 1'b1;
      wp_odd_q <= head_addr[0];
      wp_last_q <= head_last;
      wp_end_lane_q <= head_end_lane;
      wp_wrap_lg_q <= head_wrap_lg;
    end else if (sq_wp_take) begin
      wp_first_q <= 1'b0;
      wp_pos_q   <= pos_next;
      wp_left_q  <= wp_left_q - {{(LEFT_W - 2) {1'b0}}, 2'd2};
      if (op_end) begin
        wp_active_q <= 1'b0;
      end
    end
  end

  // PERIOD BYTES
  wire [1:0] pair = wp_pos_q[2:1];
  wire [AXI_DATA_W-1:0] head_data = word_head[AXI_DATA_W-1:0];
  wire [AXI_STRB_W-1:0] head_strb = word_head[WORD_W-1:AXI_DATA_W];
  wire [15:0] pair_data = head_data[pair*16+:16];
  wire [1:0] pair_strb = head_strb[pair*2+:2];

  assign wp_data = pair_data;
  assign wp_mask = {!pair_strb[1] || (wp_left_q == 1), !pair_strb[0] || (wp_first_q && wp_odd_q)};
  assign wp_ready = wp_active_q && !word_empty;
  assign wp_idle = !wp_active_q && op_empty;
  assign wp_op_full = op_full;

endmodule
