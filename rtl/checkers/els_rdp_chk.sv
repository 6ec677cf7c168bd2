// Assertions for the read path.
module els_rdp_chk (
    clk,
    rst_n,
    sq_rp_push,
    op_full,
    rp_rx_valid_s1,
    rp_hold_q,
    chg0,
    chg1,
    bytes_ok,
    word_out,
    dest_rbuf,
    rp_pushed_q,
    rp_rsv_q,
    rp_cpl_valid,
    rp_rel_valid,
    rp_rel_words,
    rp_end_seen_q,
    rp_words_q,
    rp_periods_q,
    rp_state_q,
    rp_flush_q,
    rp_burst_q,
    rp_tmo_ext_q,
    sq_rb_lat_long,
    rp_carry_q,
    settle_cut,
    sq_rb_start,
    sq_rb_read,
    sq_rb_first,
    progress,
    tmo_hit,
    rp_tmo_save_q,
    rp_settled_q,
    rp_resume_q,
    rp_gain_q,
    dest_cmp,
    load,
    head_dest,
    head_first,
    rp_asm_q,
    rp_asm_err_q,
    sq_rb_drop,
    byte_valid,
    use_byte,
    word_rd,
    in_tmo,
    receiving,
    rp_read_q,
    rp_timed_out_q,
    rp_tmo_cnt_q,
    rp_rcvd_q,
    rp_fail_q,
    rp_pass_q
);

  `include "els_defs.vh"

  localparam integer PER_W = 13;
  localparam integer COUNT_W = 8;

  input logic clk;
  input logic rst_n;
  input logic sq_rp_push;
  input logic op_full;
  input logic rp_rx_valid_s1;
  input logic rp_hold_q;
  input logic chg0;
  input logic chg1;
  input logic bytes_ok;
  input logic word_out;
  input logic dest_rbuf;
  input logic [BUF_CNT_W-1:0] rp_pushed_q;
  input logic [BUF_CNT_W-1:0] rp_rsv_q;
  input logic rp_cpl_valid;
  input logic rp_rel_valid;
  input logic [BUF_CNT_W-1:0] rp_rel_words;
  input logic rp_end_seen_q;
  input logic [PER_W-1:0] rp_words_q;
  input logic [PER_W-1:0] rp_periods_q;
  input logic [1:0] rp_state_q;
  input logic rp_flush_q;
  input logic rp_burst_q;
  input logic rp_tmo_ext_q;
  input logic sq_rb_lat_long;
  input logic rp_carry_q;
  input logic settle_cut;
  input logic sq_rb_start;
  input logic sq_rb_read;
  input logic sq_rb_first;
  input logic progress;
  input logic tmo_hit;
  input logic [TIMEOUT_W-1:0] rp_tmo_save_q;
  input logic rp_settled_q;
  input logic rp_resume_q;
  input logic rp_gain_q;
  input logic dest_cmp;
  input logic load;
  input logic [DEST_W-1:0] head_dest;
  input logic head_first;
  input logic [AXI_DATA_W-1:0] rp_asm_q;
  input logic rp_asm_err_q;
  input logic [DROP_W-1:0] sq_rb_drop;
  input logic byte_valid;
  input logic use_byte;
  input logic word_rd;
  input logic in_tmo;
  input logic receiving;
  input logic rp_read_q;
  input logic rp_timed_out_q;
  input logic [TIMEOUT_W-1:0] rp_tmo_cnt_q;
  input logic [LEN_W:0] rp_rcvd_q;
  input logic [DQ_BITS-1:0] rp_fail_q;
  input logic [DQ_BITS*PASS_CNT_W-1:0] rp_pass_q;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_op_room :
  assert property (sq_rp_push |-> !op_full);
  a_serializer_free :
  assert property (rp_hold_q |-> !((chg0 || chg1) && bytes_ok));
  a_push_in_reservation :
  assert property (word_out && dest_rbuf |-> rp_pushed_q < rp_rsv_q);
  a_release_with_cpl :
  assert property (rp_rel_valid |-> rp_cpl_valid && (rp_rel_words != '0));
  a_words_within_burst :
  assert property (rp_end_seen_q |-> rp_words_q <= rp_periods_q);
  a_state_legal :
  assert property (rp_state_q != 2'd3);
  a_flush_after_words :
  assert property (rp_flush_q |-> !rp_rx_valid_s1);
  a_second_count_only_long :
  assert property (rp_tmo_ext_q && rp_burst_q |-> sq_rb_lat_long);
  // TIMEOUT COUNT
  // Only a resume that got no byte hands its count to the next resume, and no word counts once
  // every piece of the burst is complete.
  a_carry_from_empty_resume :
  assert property ($rose(
      rp_carry_q
  ) |-> $past(
      settle_cut && !rp_settled_q && !dest_cmp && rp_resume_q && !rp_gain_q
  ));
  a_count_while_receiving :
  assert property (tmo_hit |-> rp_state_q == 2'd1);

  // PARTIAL WORD OF A CUT PIECE
  // From the cut of a traffic piece to the load of its resume no op touches the assembly word
  logic word_held_q;
  wire  resume_load = load && (head_dest != DEST_CMP) && !head_first;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_held_q <= 1'b0;
    end else if (settle_cut && !rp_settled_q && !dest_cmp) begin
      word_held_q <= 1'b1;
    end else if (resume_load) begin
      word_held_q <= 1'b0;
    end
  end

  a_cut_word_kept :
  assert property (word_held_q |=> $stable(rp_asm_q) && $stable(rp_asm_err_q));
  c_pattern_between :
  cover property (word_held_q && load && (head_dest == DEST_CMP));

  // CUT READS
  // A piece counts as empty when no word brought it a byte before the cut
  logic byte_seen_q;  // the current piece got a byte
  logic cut_empty_q;  // the last cut piece got no byte
  logic resumed_q;  // the current piece resumes a cut one with its count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      byte_seen_q <= 1'b0;
      cut_empty_q <= 1'b0;
      resumed_q   <= 1'b0;
    end else begin
      if (sq_rb_start) byte_seen_q <= 1'b0;
      else if (progress) byte_seen_q <= 1'b1;
      if (sq_rb_start && sq_rb_first) cut_empty_q <= 1'b0;
      else if (settle_cut && !rp_settled_q) cut_empty_q <= !byte_seen_q;
      if (sq_rb_start) resumed_q <= sq_rb_read && !sq_rb_first && rp_carry_q;
    end
  end

  c_cut_paused_resumed :
  cover property (sq_rb_start && sq_rb_read && !sq_rb_first && rp_carry_q && rp_tmo_save_q != '0);
  c_cut_empty_timeout :
  cover property (resumed_q && cut_empty_q && tmo_hit);

  // BYTES AHEAD OF THE FIRST PIECE
  // The bytes of a read burst are counted here in arrival order, once as the serializer hands
  // them on and once per returned word. The first sq_rb_drop of them (a lead and the even byte
  // of an odd start) belong to no piece.
  logic [DROP_W-1:0] drop_q;
  logic [COUNT_W-1:0] handed_q;  // bytes the serializer gave out in this burst
  logic [COUNT_W-1:0] brought_q;  // bytes the returned words of this burst brought
  wire [1:0] word_bytes = {1'b0, chg0} + {1'b0, chg1};
  wire [COUNT_W:0] brought_next = {1'b0, brought_q} + {{(COUNT_W - 1) {1'b0}}, word_bytes};
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= '0;
      handed_q <= '0;
      brought_q <= '0;
    end else if (sq_rb_start) begin
      drop_q <= sq_rb_read ? sq_rb_drop : '0;
      handed_q <= '0;
      brought_q <= '0;
    end else begin
      if (byte_valid && (handed_q != '1)) begin
        handed_q <= handed_q + 1'b1;
      end
      if (word_rd) begin
        brought_q <= brought_next[COUNT_W] ? '1 : brought_next[COUNT_W-1:0];
      end
    end
  end

  // A dropped byte reaches no buffer, line or compare
  wire drop_byte = byte_valid && rp_read_q && ({{(COUNT_W - DROP_W) {1'b0}}, drop_q} > handed_q);
  a_drop_not_used :
  assert property (drop_byte |-> !use_byte && !word_out);
  a_drop_not_stored :
  assert property (drop_byte |=> $stable(
      rp_asm_q
  ) && $stable(
      rp_rcvd_q
  ) && $stable(
      rp_pushed_q
  ) && $stable(
      rp_fail_q
  ) && $stable(
      rp_pass_q
  ));

  // A word that brings a byte past the dropped ones to a receiving piece restarts the timeout count,
  // a word without a byte steps it inside its window, and a word that brings only dropped bytes
  // does neither
  wire range_word = word_rd && receiving && (word_bytes != 2'd0) &&
      (brought_next > {{(COUNT_W + 1 - DROP_W) {1'b0}}, drop_q});
  wire pause_word = word_rd && (word_bytes == 2'd0) && in_tmo && receiving && !rp_timed_out_q;
  a_range_word_restarts :
  assert property (range_word |=> rp_tmo_cnt_q == '0);
  a_pause_word_steps :
  assert property (pause_word |=> rp_tmo_cnt_q == $past(rp_tmo_cnt_q) + 1'b1);
  wire drop_word = word_rd && (word_bytes != 2'd0) &&
      (brought_next <= {{(COUNT_W + 1 - DROP_W) {1'b0}}, drop_q});
  a_drop_word_no_progress :
  assert property (drop_word |-> !progress && !tmo_hit);
  a_drop_word_count_kept :
  assert property (drop_word |=> $stable(rp_tmo_cnt_q));
  wire lead_word_counted = drop_word && (drop_q > 1) && in_tmo && receiving && !rp_timed_out_q &&
      (rp_tmo_cnt_q != '0);
  c_lead_word_count_kept :
  cover property (lead_word_counted ##1 $stable(rp_tmo_cnt_q));
  c_lead_dropped :
  cover property (drop_byte && (drop_q > 1) && (handed_q == COUNT_W'(drop_q - 1)));

endmodule

bind els_rdp els_rdp_chk u_chk (.*);
