// Sequencer, read path and write path with a loadable template table; the op bus and buffers are driven by cocotb.
module tb_chan_path (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  1:0] cfg_var_lat,
    input  wire [  9:0] cfg_lat,
    input  wire [  1:0] cfg_ck_div,
    input  wire [  5:0] cfg_wrap_lg,
    input  wire [  7:0] cfg_page_lg,
    input  wire [ 23:0] cfg_cs_max,
    input  wire [  7:0] cfg_hmin,
    input  wire [ 15:0] cfg_timeout,
    input  wire [ 31:0] cfg_wake_pulse,
    input  wire [ 15:0] dt_strobe,
    input  wire [ 79:0] dt_deskew,
    input  wire [127:0] cfg_pattern,
    input  wire [  1:0] tr_cmp_shift,
    input  wire         tt_wr,
    input  wire [  3:0] tt_wr_idx,
    input  wire [127:0] tt_wr_data,
    input  wire         sc_op_valid,
    output wire         sq_op_ready,
    input  wire [  2:0] sc_op_kind,
    input  wire         sc_op_chain,
    input  wire         sc_op_cs,
    input  wire [  3:0] sc_op_tmpl,
    input  wire [ 27:0] sc_op_addr,
    input  wire [ 10:0] sc_op_len,
    input  wire [  1:0] sc_op_dest,
    input  wire [  3:0] sc_op_tag,
    input  wire         sc_op_first,
    input  wire         sc_op_last,
    input  wire [  7:0] sc_op_rsv,
    input  wire [  7:0] sc_op_strobe,
    input  wire [ 39:0] sc_op_deskew,
    output wire         sq_burst_open,
    output wire         sq_idle,
    output wire         sq_mt_end,
    input  wire         wb_rd_valid,
    input  wire [ 63:0] wb_rd_data,
    input  wire [  7:0] wb_rd_strb,
    output wire         wp_pop,
    output wire         rp_push,
    output wire [ 63:0] rp_push_data,
    output wire         rp_push_err,
    output wire         rp_rel_valid,
    output wire [  7:0] rp_rel_words,
    output wire         xw_valid,
    output wire [  2:0] xw_line,
    output wire [  2:0] xw_word,
    output wire [ 63:0] xw_data,
    output wire         xw_err,
    output wire         rp_cmp_valid,
    output wire [  7:0] rp_cmp_fail,
    output wire [ 31:0] rp_cmp_pass,
    output wire         rp_cpl_valid,
    output wire [  1:0] rp_cpl_status,
    output wire [ 11:0] rp_cpl_bytes,
    output wire         rp_timeout,
    output wire         phy_ck_en,
    output wire         phy_ck_div,
    output wire [  1:0] phy_cs_n,
    output wire [ 15:0] phy_dq_out,
    output wire         phy_dq_oe,
    output wire [  1:0] phy_rwds_out,
    output wire         phy_rwds_oe,
    input  wire         phy_rx_valid,
    input  wire [  1:0] phy_rwds_in,
    input  wire [ 15:0] phy_dq_in,
    output wire [  7:0] phy_strobe_code,
    output wire [ 39:0] phy_deskew_code
);

  // TEMPLATE TABLE
  reg [127:0] tt_mem[0:15];
  reg [127:0] tt_entry;
  wire [3:0] tt_idx;

  always @(posedge clk) begin
    if (tt_wr) begin
      tt_mem[tt_wr_idx] <= tt_wr_data;
    end
    tt_entry <= tt_mem[tt_idx];
  end

  // UNIT WIRING
  wire [2:0] sq_desc_kind;
  wire [1:0] sq_desc_dest;
  wire [3:0] sq_desc_tag;
  wire [7:0] sq_desc_pos;
  wire [10:0] sq_desc_len;
  wire sq_desc_first;
  wire sq_desc_last;
  wire [7:0] sq_desc_rsv;
  wire [2:0] sq_desc_wrap_lg;
  wire sq_desc_chain;
  wire sq_rp_push;
  wire rp_op_full;
  wire sq_wp_push;
  wire wp_op_full;
  wire sq_rb_start;
  wire [5:0] sq_rb_drop;
  wire rp_resume_empty;
  wire sq_rb_read;
  wire sq_rb_first;
  wire [2:0] sq_rb_ca;
  wire [4:0] sq_rb_lat;
  wire sq_rb_lat_long;
  wire [7:0] sq_rb_timeout;
  wire sq_rb_end;
  wire [12:0] sq_rb_periods;
  wire rp_drained;
  wire [1:0] rp_ret_bytes;
  wire sq_wp_take;
  wire [15:0] wp_data;
  wire [1:0] wp_mask;
  /* verilator lint_off UNUSEDSIGNAL */
  // Status outputs used only inside the channel wrapper
  wire wp_ready;
  wire wp_idle;
  /* verilator lint_on UNUSEDSIGNAL */

  els_seq u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_var_lat    (cfg_var_lat),
      .cfg_lat        (cfg_lat),
      .cfg_ck_div     (cfg_ck_div),
      .cfg_wrap_lg    (cfg_wrap_lg),
      .cfg_page_lg    (cfg_page_lg),
      .cfg_cs_max     (cfg_cs_max),
      .cfg_hmin       (cfg_hmin),
      .cfg_timeout    (cfg_timeout),
      .cfg_wake_pulse (cfg_wake_pulse),
      .dt_strobe      (dt_strobe),
      .dt_deskew      (dt_deskew),
      .dt_moving      (2'b00),
      .sq_tt_idx      (tt_idx),
      .tt_entry       (tt_entry),
      .sc_op_valid    (sc_op_valid),
      .sq_op_ready    (sq_op_ready),
      .sc_op_kind     (sc_op_kind),
      .sc_op_chain    (sc_op_chain),
      .sc_op_cs       (sc_op_cs),
      .sc_op_tmpl     (sc_op_tmpl),
      .sc_op_addr     (sc_op_addr),
      .sc_op_len      (sc_op_len),
      .sc_op_dest     (sc_op_dest),
      .sc_op_tag      (sc_op_tag),
      .sc_op_first    (sc_op_first),
      .sc_op_last     (sc_op_last),
      .sc_op_rsv      (sc_op_rsv),
      .sc_op_strobe   (sc_op_strobe),
      .sc_op_deskew   (sc_op_deskew),
      .sq_burst_open  (sq_burst_open),
      .sq_idle        (sq_idle),
      .sq_mt_end      (sq_mt_end),
      .sq_desc_kind   (sq_desc_kind),
      .sq_desc_dest   (sq_desc_dest),
      .sq_desc_tag    (sq_desc_tag),
      .sq_desc_pos    (sq_desc_pos),
      .sq_desc_len    (sq_desc_len),
      .sq_desc_first  (sq_desc_first),
      .sq_desc_last   (sq_desc_last),
      .sq_desc_rsv    (sq_desc_rsv),
      .sq_desc_wrap_lg(sq_desc_wrap_lg),
      .sq_desc_chain  (sq_desc_chain),
      .sq_rp_push     (sq_rp_push),
      .rp_op_full     (rp_op_full),
      .sq_wp_push     (sq_wp_push),
      .wp_op_full     (wp_op_full),
      .sq_rb_start    (sq_rb_start),
      .sq_rb_drop     (sq_rb_drop),
      .rp_resume_empty(rp_resume_empty),
      .sq_rb_read     (sq_rb_read),
      .sq_rb_first    (sq_rb_first),
      .sq_rb_ca       (sq_rb_ca),
      .sq_rb_lat      (sq_rb_lat),
      .sq_rb_lat_long (sq_rb_lat_long),
      .sq_rb_timeout  (sq_rb_timeout),
      .sq_rb_end      (sq_rb_end),
      .sq_rb_periods  (sq_rb_periods),
      .rp_drained     (rp_drained),
      .rp_ret_bytes   (rp_ret_bytes),
      .rp_timeout     (rp_timeout),
      .sq_wp_take     (sq_wp_take),
      .wp_data        (wp_data),
      .wp_mask        (wp_mask),
      .phy_ck_en      (phy_ck_en),
      .phy_ck_div     (phy_ck_div),
      .phy_cs_n       (phy_cs_n),
      .phy_dq_out     (phy_dq_out),
      .phy_dq_oe      (phy_dq_oe),
      .phy_rwds_out   (phy_rwds_out),
      .phy_rwds_oe    (phy_rwds_oe),
      .phy_rx_valid   (phy_rx_valid),
      .phy_rwds_in    (phy_rwds_in),
      .phy_strobe_code(phy_strobe_code),
      .phy_deskew_code(phy_deskew_code)
  );

  els_rdp u_rdp (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_pattern    (cfg_pattern),
      .tr_cmp_shift   (tr_cmp_shift),
      .sq_rp_push     (sq_rp_push),
      .sq_desc_kind   (sq_desc_kind),
      .sq_desc_dest   (sq_desc_dest),
      .sq_desc_tag    (sq_desc_tag),
      .sq_desc_pos    (sq_desc_pos),
      .sq_desc_len    (sq_desc_len),
      .sq_desc_first  (sq_desc_first),
      .sq_desc_last   (sq_desc_last),
      .sq_desc_rsv    (sq_desc_rsv),
      .sq_desc_wrap_lg(sq_desc_wrap_lg),
      .sq_desc_chain  (sq_desc_chain),
      .rp_op_full     (rp_op_full),
      .sq_rb_start    (sq_rb_start),
      .sq_rb_drop     (sq_rb_drop),
      .rp_resume_empty(rp_resume_empty),
      .sq_rb_read     (sq_rb_read),
      .sq_rb_first    (sq_rb_first),
      .sq_rb_ca       (sq_rb_ca),
      .sq_rb_lat      (sq_rb_lat),
      .sq_rb_lat_long (sq_rb_lat_long),
      .sq_rb_timeout  (sq_rb_timeout),
      .sq_rb_end      (sq_rb_end),
      .sq_rb_periods  (sq_rb_periods),
      .rp_drained     (rp_drained),
      .rp_ret_bytes   (rp_ret_bytes),
      .rp_timeout     (rp_timeout),
      .phy_rx_valid   (phy_rx_valid),
      .phy_rwds_in    (phy_rwds_in),
      .phy_dq_in      (phy_dq_in),
      .rp_push        (rp_push),
      .rp_push_data   (rp_push_data),
      .rp_push_err    (rp_push_err),
      .rp_rel_valid   (rp_rel_valid),
      .rp_rel_words   (rp_rel_words),
      .rp_xw_valid    (xw_valid),
      .rp_xw_line     (xw_line),
      .rp_xw_word     (xw_word),
      .rp_xw_data     (xw_data),
      .rp_xw_err      (xw_err),
      .rp_cmp_valid   (rp_cmp_valid),
      .rp_cmp_fail    (rp_cmp_fail),
      .rp_cmp_pass    (rp_cmp_pass),
      .rp_cpl_valid   (rp_cpl_valid),
      .rp_cpl_status  (rp_cpl_status),
      .rp_cpl_bytes   (rp_cpl_bytes)
  );

  els_wrp u_wrp (
      .clk            (clk),
      .rst_n          (rst_n),
      .sq_wp_push     (sq_wp_push),
      .sq_desc_pos    (sq_desc_pos),
      .sq_desc_len    (sq_desc_len),
      .sq_desc_last   (sq_desc_last),
      .sq_desc_wrap_lg(sq_desc_wrap_lg),
      .wp_op_full     (wp_op_full),
      .sq_wp_take     (sq_wp_take),
      .wp_data        (wp_data),
      .wp_mask        (wp_mask),
      .wp_ready       (wp_ready),
      .wp_idle        (wp_idle),
      .wb_rd_valid    (wb_rd_valid),
      .wb_rd_data     (wb_rd_data),
      .wb_rd_strb     (wb_rd_strb),
      .wp_pop         (wp_pop)
  );

endmodule
