// Assertions for the XIP read port.
module els_xip_port_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] x_arid,
    input logic [31:0] x_araddr,
    input logic [ 7:0] x_arlen,
    input logic [ 2:0] x_arsize,
    input logic [ 1:0] x_arburst,
    input logic        x_arvalid,
    input logic        x_arready,
    input logic [ 3:0] x_rid,
    input logic [63:0] x_rdata,
    input logic [ 1:0] x_rresp,
    input logic        x_rlast,
    input logic        x_rvalid,
    input logic        x_rready,
    input logic        pm_close,
    input logic        xp_ar_idle,
    input logic        xp_up_q,
    input logic [ 2:0] xp_out_cnt_q,
    input logic [ 2:0] xp_old_q,
    input logic        xp_ar_valid_q,
    input logic        xp_txn_full,
    input logic        xp_bt_valid,
    input logic        xb_bt_ready,
    input logic [31:0] xp_bt_addr,
    input logic [ 1:0] xp_bt_resp,
    input logic        xp_bt_first,
    input logic        xp_bt_last,
    input logic        xp_bt_keep,
    input logic        xp_bt_revisit
);

  localparam logic [2:0] MaxAr = 3'd4;

  // HANDSHAKE HOLD
  property p_hold(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_ar_hold :
  assert property (p_hold(x_arvalid, x_arready, {x_arid, x_araddr, x_arlen, x_arsize, x_arburst}));

  a_r_hold :
  assert property (p_hold(x_rvalid, x_rready, {x_rid, x_rdata, x_rresp, x_rlast}));

  a_bt_hold :
  assert property (p_hold(
      xp_bt_valid, xb_bt_ready, {xp_bt_addr, xp_bt_first, xp_bt_last, xp_bt_keep, xp_bt_revisit}
  ));

  // ACCEPTANCE LIMITS
  a_out_max :
  assert property (@(posedge clk) disable iff (!rst_n) xp_out_cnt_q <= MaxAr);

  a_ar_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    x_arready |-> xp_up_q && !pm_close && xp_out_cnt_q < MaxAr);

  // Bursts decoded before a flush are outstanding ones
  a_old_within :
  assert property (@(posedge clk) disable iff (!rst_n) xp_old_q <= xp_out_cnt_q);

  a_txn_room :
  assert property (@(posedge clk) disable iff (!rst_n) xp_ar_valid_q |-> !xp_txn_full);

  // RESPONSE ORDER
  // A shadow queue of the accepted ARs gives the ID and length each R beat must carry.
  logic [3:0] ord_id[MaxAr];
  logic [7:0] ord_len[MaxAr];
  logic [1:0] ord_wr;
  logic [1:0] ord_rd;
  logic [2:0] ord_cnt;
  logic [7:0] ord_beat;
  wire ar_fire = x_arvalid && x_arready;
  wire r_fire = x_rvalid && x_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ord_wr   <= '0;
      ord_rd   <= '0;
      ord_cnt  <= '0;
      ord_beat <= '0;
    end else begin
      if (ar_fire) begin
        ord_id[ord_wr] <= x_arid;
        ord_len[ord_wr] <= x_arlen;
        ord_wr <= ord_wr + 1'b1;
      end
      if (r_fire) begin
        if (x_rlast) begin
          ord_rd   <= ord_rd + 1'b1;
          ord_beat <= '0;
        end else begin
          ord_beat <= ord_beat + 1'b1;
        end
      end
      ord_cnt <= ord_cnt + (ar_fire ? 3'd1 : 3'd0) - ((r_fire && x_rlast) ? 3'd1 : 3'd0);
    end
  end

  a_r_owed :
  assert property (@(posedge clk) disable iff (!rst_n) x_rvalid |-> ord_cnt != 0);

  a_r_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    x_rvalid && ord_cnt != 0 |-> x_rid == ord_id[ord_rd]);

  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    x_rvalid && ord_cnt != 0 |-> x_rlast == (ord_beat == ord_len[ord_rd]));

  a_cnt_match :
  assert property (@(posedge clk) disable iff (!rst_n) ord_cnt == xp_out_cnt_q);

  // IDLE
  a_idle_after_ar :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |=> !xp_ar_idle);

  a_idle_none_open :
  assert property (@(posedge clk) disable iff (!rst_n) xp_ar_idle |-> ord_cnt == 0);

  a_idle_rises :
  assert property (@(posedge clk) disable iff (!rst_n) ord_cnt == 0 |-> xp_ar_idle);

  // LINE REVISITS
  // Every segment that comes back to the first line of its burst is flagged, and only those.
  logic        walk_busy_q;
  logic        walk_left_q;
  logic [25:0] walk_tag_q;
  wire         bt_fire = xp_bt_valid && xb_bt_ready;
  wire         bt_home = (xp_bt_addr[31:6] == walk_tag_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_busy_q <= 1'b0;
      walk_left_q <= 1'b0;
      walk_tag_q  <= '0;
    end else if (bt_fire) begin
      walk_busy_q <= !xp_bt_last;
      if (!walk_busy_q) begin
        walk_tag_q  <= xp_bt_addr[31:6];
        walk_left_q <= 1'b0;
      end else if (!bt_home) begin
        walk_left_q <= 1'b1;
      end
    end
  end

  // An error burst reads no line, so only an OKAY burst is flagged on its return
  a_revisit_flagged :
  assert property (@(posedge clk) disable iff (!rst_n)
    xp_bt_valid && xp_bt_first && (xp_bt_resp == 2'd0) && walk_busy_q && walk_left_q && bt_home
    |-> xp_bt_revisit);

  a_revisit_home :
  assert property (@(posedge clk) disable iff (!rst_n)
    xp_bt_valid && xp_bt_revisit |-> walk_busy_q && walk_left_q && bt_home);

  a_keep_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    xp_bt_valid && xp_bt_keep |-> !walk_busy_q || (!walk_left_q && bt_home));

  // COVER
  c_revisit :
  cover property (@(posedge clk) disable iff (!rst_n) xp_bt_valid && xp_bt_revisit);

  c_four_out :
  cover property (@(posedge clk) disable iff (!rst_n) xp_out_cnt_q == MaxAr);

endmodule

bind els_xip_port els_xip_port_chk u_chk (.*);
