// Piece splitter: length, buffer words and next position of one queue entry piece.
module els_split (
    clk,
    rst_n,
    sl_start,
    sl_flush,
    sl_pos,
    sl_rem,
    sl_addr,
    sl_wrap_lg,
    sl_dev_wrap,
    sl_rb_apply,
    sl_chain,
    sl_page_lg,
    sl_cs_room,
    sl_bu_room,
    rb_free,
    sl_done,
    sl_n,
    sl_len,
    sl_words,
    sl_last,
    sl_pos_next,
    sl_rem_next,
    sl_addr_next,
    sl_room_next
);

  `include "els_defs.vh"

  localparam integer POS_W = DEV_ADDR_W + 1;  // unrolled position, a wrap runs past its container
  localparam integer CNT_W = LEN_W + 1;  // 0 to 2048 bytes
  localparam integer ROOM_W = 16;
  localparam integer CS_ROOM_W = CS_MAX_W;
  localparam [ROOM_W-1:0] ROOM_MAX = {ROOM_W{1'b1}};
  localparam integer WORD_CAP_INT = BUF_DEPTH * 8;
  localparam [ROOM_W-1:0] WORD_CAP_BYTES = WORD_CAP_INT[ROOM_W-1:0];

  input wire clk;
  input wire rst_n;

  // CANDIDATE, held stable from sl_start to sl_done
  input wire sl_start;
  input wire sl_flush;
  input wire [POS_W-1:0] sl_pos;
  input wire [CNT_W-1:0] sl_rem;
  input wire [DEV_ADDR_W-1:0] sl_addr;
  input wire [WRAP_LG_W-1:0] sl_wrap_lg;
  input wire sl_dev_wrap;
  input wire sl_rb_apply;
  input wire sl_chain;
  input wire [PAGE_LG_W-1:0] sl_page_lg;
  input wire [CS_ROOM_W-1:0] sl_cs_room;
  input wire [CS_ROOM_W-1:0] sl_bu_room;
  input wire [BUF_CNT_W-1:0] rb_free;

  // PIECE
  output reg sl_done;
  output reg [CNT_W-1:0] sl_n;
  output reg [LEN_W-1:0] sl_len;
  output reg [BUF_CNT_W-1:0] sl_words;
  output reg sl_last;
  output reg [POS_W-1:0] sl_pos_next;
  output reg [CNT_W-1:0] sl_rem_next;
  output reg [DEV_ADDR_W-1:0] sl_addr_next;
  output reg [CS_ROOM_W-1:0] sl_room_next;

  reg sl_v1_q;
  reg sl_v2_q;
  reg sl_v3_q;

  reg [ROOM_W-1:0] sl_rem_room_q;
  reg [ROOM_W-1:0] sl_page_room_q;
  reg [ROOM_W-1:0] sl_cont_room_q;
  reg [ROOM_W-1:0] sl_cs_room_q;
  reg [ROOM_W-1:0] sl_word_room_q;
  reg [ROOM_W-1:0] sl_rb_room_q;

  reg [ROOM_W-1:0] sl_min_a_q;
  reg [ROOM_W-1:0] sl_min_b_q;
  reg [ROOM_W-1:0] sl_min_c_q;

  reg [CNT_W-1:0] sl_n_q;

  // STAGE 1, ROOM TO EACH LIMIT
  wire [ROOM_W-1:0] sl_page_size = {{(ROOM_W - 1) {1'b0}}, 1'b1} << sl_page_lg;
  wire [ROOM_W-1:0] sl_page_off = sl_pos[ROOM_W-1:0] & (sl_page_size - 1'b1);
  wire [ROOM_W-1:0] sl_cont_size = {{(ROOM_W - 1) {1'b0}}, 1'b1} << sl_wrap_lg;
  wire [ROOM_W-1:0] sl_cont_off = sl_pos[ROOM_W-1:0] & (sl_cont_size - 1'b1);
  wire [ROOM_W-1:0] sl_low3 = {{(ROOM_W - 3) {1'b0}}, sl_pos[2:0]};
  wire [ROOM_W-1:0] sl_rb_bytes = {{(ROOM_W - BUF_CNT_W - 3) {1'b0}}, rb_free, 3'b000};
  wire [ROOM_W-1:0] sl_cs_base = sl_chain ? {{(ROOM_W - CS_ROOM_W) {1'b0}}, sl_bu_room}
                                          : {{(ROOM_W - CS_ROOM_W) {1'b0}}, sl_cs_room};
  wire [ROOM_W-1:0] sl_cs_odd = sl_chain ? {ROOM_W{1'b0}} : {{(ROOM_W - 1) {1'b0}}, sl_pos[0]};

  // A device wrap command stays inside its container, so neither the page nor
  // the container end limits it; its words are counted on the unrolled span.
  wire [ROOM_W-1:0] sl_page_room_d = sl_dev_wrap ? ROOM_MAX : sl_page_size - sl_page_off;
  wire [ROOM_W-1:0] sl_cont_room_d =
      (sl_dev_wrap || (sl_wrap_lg == {WRAP_LG_W{1'b0}})) ? ROOM_MAX : sl_cont_size - sl_cont_off;
  wire [ROOM_W-1:0] sl_cs_room_d = (sl_cs_base > sl_cs_odd) ? sl_cs_base - sl_cs_odd : {ROOM_W{1'b0}};
  wire [ROOM_W-1:0] sl_word_room_d = WORD_CAP_BYTES - sl_low3;
  wire [ROOM_W-1:0] sl_rb_room_d =
      !sl_rb_apply ? ROOM_MAX : (rb_free == {BUF_CNT_W{1'b0}}) ? {ROOM_W{1'b0}} : sl_rb_bytes - sl_low3;

  // STAGE 3, PIECE LENGTH
  wire sl_a_le_b = (sl_min_a_q <= sl_min_b_q);
  wire sl_a_le_c = (sl_min_a_q <= sl_min_c_q);
  wire sl_b_le_c = (sl_min_b_q <= sl_min_c_q);
  /* verilator lint_off UNUSEDSIGNAL */
  // The remaining length bounds the minimum, so the upper bits are zero.
  wire [ROOM_W-1:0] sl_min_d = (sl_a_le_b && sl_a_le_c) ? sl_min_a_q :
                               sl_b_le_c ? sl_min_b_q : sl_min_c_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // STAGE 4, NEXT POSITION AND WORDS
  /* verilator lint_off UNUSEDSIGNAL */
  // The span is at most 1038, so bit 11 and the byte offset are not needed.
  wire [CNT_W-1:0] sl_word_span = {{(CNT_W - 3) {1'b0}}, sl_pos[2:0]} + sl_n_q + {{(CNT_W - 3) {1'b0}}, 3'd7};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CS_ROOM_W-1:0] sl_cs_used = sl_chain ? sl_bu_room : sl_cs_room - {{(CS_ROOM_W - 1) {1'b0}}, sl_pos[0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sl_v1_q <= 1'b0;
      sl_rem_room_q <= {ROOM_W{1'b0}};
      sl_page_room_q <= {ROOM_W{1'b0}};
      sl_cont_room_q <= {ROOM_W{1'b0}};
      sl_cs_room_q <= {ROOM_W{1'b0}};
      sl_word_room_q <= {ROOM_W{1'b0}};
      sl_rb_room_q <= {ROOM_W{1'b0}};
      sl_v2_q <= 1'b0;
      sl_min_a_q <= {ROOM_W{1'b0}};
      sl_min_b_q <= {ROOM_W{1'b0}};
      sl_min_c_q <= {ROOM_W{1'b0}};
      sl_v3_q <= 1'b0;
      sl_n_q <= {CNT_W{1'b0}};
      sl_done <= 1'b0;
      sl_n <= {CNT_W{1'b0}};
      sl_len <= {LEN_W{1'b0}};
      sl_words <= {BUF_CNT_W{1'b0}};
      sl_last <= 1'b0;
      sl_pos_next <= {POS_W{1'b0}};
      sl_rem_next <= {CNT_W{1'b0}};
      sl_addr_next <= {DEV_ADDR_W{1'b0}};
      sl_room_next <= {CS_ROOM_W{1'b0}};
    end else begin
      // Stage 1, rooms
      sl_v1_q <= sl_start & ~sl_flush;
      if (sl_start) begin
        sl_rem_room_q  <= {{(ROOM_W - CNT_W) {1'b0}}, sl_rem};
        sl_page_room_q <= sl_page_room_d;
        sl_cont_room_q <= sl_cont_room_d;
        sl_cs_room_q   <= sl_cs_room_d;
        sl_word_room_q <= sl_word_room_d;
        sl_rb_room_q   <= sl_rb_room_d;
      end

      // Stage 2, pairwise minimum
      sl_v2_q <= sl_v1_q & ~sl_flush;
      if (sl_v1_q) begin
        sl_min_a_q <= (sl_rem_room_q < sl_page_room_q) ? sl_rem_room_q : sl_page_room_q;
        sl_min_b_q <= (sl_cont_room_q < sl_cs_room_q) ? sl_cont_room_q : sl_cs_room_q;
        sl_min_c_q <= (sl_word_room_q < sl_rb_room_q) ? sl_word_room_q : sl_rb_room_q;
      end

      // Stage 3, piece length
      sl_v3_q <= sl_v2_q & ~sl_flush;
      if (sl_v2_q) begin
        sl_n_q <= sl_min_d[CNT_W-1:0];
      end

      // Stage 4, next position and words
      sl_done <= sl_v3_q & ~sl_flush;
      if (sl_v3_q) begin
        sl_n <= sl_n_q;
        sl_len <= sl_n_q[LEN_W-1:0] - 1'b1;
        sl_words <= sl_word_span[BUF_CNT_W+2:3];
        sl_last <= (sl_n_q == sl_rem);
        sl_pos_next <= sl_pos + {{(POS_W - CNT_W) {1'b0}}, sl_n_q};
        sl_rem_next <= sl_rem - sl_n_q;
        sl_addr_next <= sl_addr + {{(DEV_ADDR_W - CNT_W) {1'b0}}, sl_n_q};
        sl_room_next <= sl_cs_used - sl_n_q;
      end
    end
  end

endmodule
