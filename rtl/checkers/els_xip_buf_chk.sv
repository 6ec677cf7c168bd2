// Assertions for the XIP line buffer.
module els_xip_buf_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        rg_xip_flush,
    input logic [ 7:0] cfg_gate_hold,
    input logic        xb_gate_en,
    input logic        xb_fill_idle,
    input logic        xp_bt_old,
    input logic        xp_bt_valid,
    input logic        xb_bt_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [31:0] xp_bt_addr,          // line bits only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        xp_bt_last,
    input logic        xb_xrq_valid,
    input logic        ad_xrq_ready,
    input logic        ad_xrq_drop,
    input logic [ 1:0] xb_xrq_cs,
    input logic [31:0] xb_xrq_addr,
    input logic        xb_xrq_prefetch,
    input logic [ 2:0] xb_xrq_line,
    input logic        ad_inv_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [31:0] ad_inv_addr,         // offset in its 512-byte block only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [10:0] ad_inv_len,
    input logic [ 1:0] rp_xw_valid,
    input logic [ 5:0] rp_xw_line,
    input logic [ 5:0] rp_xw_word,
    input logic [ 1:0] line_state_q   [8],
    input logic [25:0] line_tag_q     [8],
    input logic [ 7:0] line_stale_q,
    input logic [ 7:0] line_reader_q,
    input logic [ 7:0] line_pin_q,
    input logic [63:0] line_arrived_q,
    input logic [63:0] line_werr_q,
    input logic        s1_bind,
    input logic        s1_alloc,
    input logic        s1_rebind,
    input logic [ 2:0] s1_bind_idx,
    input logic        s2_release,
    input logic [ 2:0] s2_line,
    input logic        la_alloc,
    input logic        pf_alloc,
    input logic        unpin,
    input logic [ 2:0] xp_bt_pin_line,
    input logic        alloc_any,
    input logic [ 2:0] victim_idx,
    input logic        req_push,
    input logic        req_full
);

  localparam logic [1:0] LineFree = 2'd0;
  localparam logic [1:0] LineAlloc = 2'd1;
  localparam logic [1:0] LineFill = 2'd2;
  localparam logic [1:0] LineValid = 2'd3;
  localparam int QuietMax = 512;  // past the largest hold

  // REQUEST HANDSHAKE
  property p_hold(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_xrq_hold :
  assert property (p_hold(
      xb_xrq_valid, ad_xrq_ready, {xb_xrq_cs, xb_xrq_addr, xb_xrq_prefetch, xb_xrq_line}
  ));

  // A dropped prefetch frees its line, a refused fill ends at once with error words
  a_drop_prefetch_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    xb_xrq_valid && ad_xrq_ready && ad_xrq_drop && xb_xrq_prefetch |=>
      line_state_q[$past(
      xb_xrq_line
  )] == LineFree);

  a_refused_fill_err :
  assert property (@(posedge clk) disable iff (!rst_n)
    xb_xrq_valid && ad_xrq_ready && ad_xrq_drop && !xb_xrq_prefetch |=>
      line_state_q[$past(
      xb_xrq_line
  )] != LineValid && line_stale_q[$past(
      xb_xrq_line
  )] && &line_arrived_q[$past(
      xb_xrq_line
  )*8+:8] && &line_werr_q[$past(
      xb_xrq_line
  )*8+:8]);

  a_req_room :
  assert property (@(posedge clk) disable iff (!rst_n) req_push |-> !req_full);

  a_xrq_line_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
    xb_xrq_valid |-> line_state_q[xb_xrq_line] == LineAlloc);

  // INVALIDATION CHUNK STAYS IN ONE 512-BYTE BLOCK
  wire [8:0] inv_offset = ad_inv_addr[8:0];
  a_inv_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    ad_inv_valid |-> ({2'b00, inv_offset} + ad_inv_len) < 11'd512);

  // BINDING
  a_bind_not_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
    s1_bind && !s1_alloc && !s1_rebind |-> !line_stale_q[s1_bind_idx] &&
      line_state_q[s1_bind_idx] != LineFree);

  a_one_reader :
  assert property (@(posedge clk) disable iff (!rst_n)
    s1_bind && !s1_rebind |-> !line_reader_q[s1_bind_idx] ||
      (s2_release && s2_line == s1_bind_idx));

  // REVISITS
  // The first line a burst binds is tracked here from the addresses alone. A later segment
  // of the same burst on that line must bind the same entry, still held as a reader.
  logic        first_seen_q;
  logic [25:0] first_tag_q;
  logic [ 2:0] first_idx_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_seen_q <= 1'b0;
      first_tag_q  <= '0;
      first_idx_q  <= '0;
    end else if (xp_bt_valid && xb_bt_ready && xp_bt_last) begin
      first_seen_q <= 1'b0;
    end else if (s1_bind && !first_seen_q) begin
      first_seen_q <= 1'b1;
      first_tag_q  <= xp_bt_addr[31:6];
      first_idx_q  <= s1_bind_idx;
    end
  end

  wire revisit = s1_bind && first_seen_q && (xp_bt_addr[31:6] == first_tag_q);

  a_revisit_same_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    revisit |-> s1_rebind && !s1_alloc && s1_bind_idx == first_idx_q);

  a_revisit_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    revisit |-> line_reader_q[first_idx_q] && line_state_q[first_idx_q] != LineFree);

  // The line entry bound on the first visit is not allocated again before the return, so
  // the return reads the same fill, stale or not.
  logic [3:0] gen[8];
  logic [3:0] first_gen_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < 8; k++) gen[k] <= 4'd0;
      first_gen_q <= 4'd0;
    end else begin
      if (alloc_any) gen[victim_idx] <= gen[victim_idx] + 4'd1;
      if (s1_bind && !first_seen_q && !(xp_bt_valid && xb_bt_ready && xp_bt_last)) begin
        first_gen_q <= (alloc_any && victim_idx == s1_bind_idx) ? gen[s1_bind_idx] + 4'd1 :
            gen[s1_bind_idx];
      end
    end
  end

  a_revisit_same_fill :
  assert property (@(posedge clk) disable iff (!rst_n) revisit |-> gen[first_idx_q] == first_gen_q);

  a_rebind_revisit :
  assert property (@(posedge clk) disable iff (!rst_n) s1_bind && s1_rebind |-> revisit);

  a_release_bound :
  assert property (@(posedge clk) disable iff (!rst_n) s2_release |-> line_reader_q[s2_line]);

  // VICTIMS
  a_victim_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_any |-> line_state_q[victim_idx] == LineFree ||
      (line_state_q[victim_idx] == LineValid && !line_reader_q[victim_idx] &&
       !line_stale_q[victim_idx] && !line_pin_q[victim_idx]));

  a_one_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({s1_alloc, la_alloc, pf_alloc}));

  // FILLS OWED
  // Fill words owed by the channels, per line, from the decoder's handshake to their arrival.
  // The XIP checker takes owed_any for its progress bound.
  logic [7:0] owed[8];
  logic [7:0] owed_any;
  always_comb begin
    for (int k = 0; k < 8; k++) owed_any[k] = owed[k] != 8'd0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < 8; k++) owed[k] <= 8'd0;
    end else begin
      for (int k = 0; k < 8; k++) begin
        if (xb_xrq_valid && ad_xrq_ready && !ad_xrq_drop && int'(xb_xrq_line) == k) begin
          owed[k] <= 8'hff;
        end else begin
          for (int ch = 0; ch < 2; ch++) begin
            if (rp_xw_valid[ch] && int'(rp_xw_line[ch*3+:3]) == k) begin
              owed[k][rp_xw_word[ch*3+:3]] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // From the decoder's handshake until its last word, a line stays in its fill state.
  for (genvar i = 0; i < 8; i++) begin : g_owed
    a_owed_filling :
    assert property (@(posedge clk) disable iff (!rst_n) owed[i] != 8'd0 |-> line_state_q[i] == LineFill);
  end

  // PINS
  a_unpin_pinned :
  assert property (@(posedge clk) disable iff (!rst_n) unpin |-> line_pin_q[xp_bt_pin_line]);

  // FILL WORDS
  for (genvar ch = 0; ch < 2; ch++) begin : g_fill
    wire [2:0] line = rp_xw_line[ch*3+:3];
    wire [2:0] word = rp_xw_word[ch*3+:3];
    a_fill_target :
    assert property (@(posedge clk) disable iff (!rst_n)
      rp_xw_valid[ch] |-> line_state_q[line] == LineFill && !line_arrived_q[{line, word}]);
  end

  a_fill_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    &rp_xw_valid |-> rp_xw_line[2:0] != rp_xw_line[5:3]);

  // LINE INVARIANTS
  for (genvar i = 0; i < 8; i++) begin : g_line
    a_free_unbound :
    assert property (@(posedge clk) disable iff (!rst_n)
      line_state_q[i] == LineFree |-> !line_reader_q[i] && !line_pin_q[i]);

    a_valid_complete :
    assert property (@(posedge clk) disable iff (!rst_n)
      line_state_q[i] == LineValid |-> &line_arrived_q[i*8+:8]);

    for (genvar j = i + 1; j < 8; j++) begin : g_pair
      a_tag_unique :
      assert property (@(posedge clk) disable iff (!rst_n)
        line_state_q[i] != LineFree && line_state_q[j] != LineFree && !line_stale_q[i] &&
          !line_stale_q[j] |-> line_tag_q[i] != line_tag_q[j]);
    end
  end

  // FLUSH
  // Every line is stale after a flush, a stale line stays stale until it is allocated
  // again, and one without reader or pin is freed at the next edge.
  a_old_alloc_stale :
  assert property (@(posedge clk) disable iff (!rst_n) s1_alloc && xp_bt_old |=> line_stale_q[$past(
      victim_idx
  )]);

  for (genvar i = 0; i < 8; i++) begin : g_flush
    a_flush_stale :
    assert property (@(posedge clk) disable iff (!rst_n)
      rg_xip_flush |=> line_state_q[i] == LineFree || line_stale_q[i]);

    // At a deep power-down entry nothing is read, pinned or filled, and no line survives
    a_idle_flush_frees :
    assert property (@(posedge clk) disable iff (!rst_n)
      rg_xip_flush && xb_fill_idle && line_reader_q == 8'd0 && line_pin_q == 8'd0 &&
        !xp_bt_valid && !alloc_any ##1 !alloc_any |=> line_state_q[i] == LineFree);

    a_stale_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
      line_stale_q[i] && !(alloc_any && victim_idx == i) |=> line_stale_q[i]);

    a_stale_freed :
    assert property (@(posedge clk) disable iff (!rst_n)
      line_stale_q[i] && !line_reader_q[i] && !line_pin_q[i] &&
        (line_state_q[i] == LineValid || (line_state_q[i] == LineFill && &line_arrived_q[i*8+:8]))
        |=> line_state_q[i] == LineFree);
  end

  // FILL IDLE
  logic [7:0] line_busy;
  always_comb begin
    for (int i = 0; i < 8; i++) begin
      line_busy[i] = (line_state_q[i] == LineAlloc) || (line_state_q[i] == LineFill);
    end
  end

  a_fill_idle_lines :
  assert property (@(posedge clk) disable iff (!rst_n)
    xb_fill_idle |-> line_busy == 8'd0 && !xb_xrq_valid);

  a_fill_idle_rises :
  assert property (@(posedge clk) disable iff (!rst_n)
    line_busy == 8'd0 && !xb_xrq_valid |-> xb_fill_idle);

  a_fill_idle_after_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_any |=> !xb_fill_idle);

  // LINE STORE CLOCK GATE
  logic gate_was_on_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_was_on_q <= 1'b0;
    end else begin
      gate_was_on_q <= xb_gate_en;
    end
  end

  a_fill_gate_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    |rp_xw_valid |-> xb_gate_en && gate_was_on_q);

  // Cycles since a line was last allocated or filling, and the hold in force in that cycle
  int unsigned quiet_q;
  logic [7:0] quiet_hold_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= QuietMax;
      quiet_hold_q <= '0;
    end else if (|line_busy) begin
      quiet_q <= 1;
      quiet_hold_q <= cfg_gate_hold;
    end else if (quiet_q < QuietMax) begin
      quiet_q <= quiet_q + 1;
    end
  end

  // The registered enable stays up for the hold plus one cycle after the last busy cycle
  a_gate_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    quiet_q <= int'(quiet_hold_q) + 1 |-> xb_gate_en);

  a_gate_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    quiet_q > int'(quiet_hold_q) + 1 |-> !xb_gate_en);

  // COVER
  c_gate_closes :
  cover property (@(posedge clk) disable iff (!rst_n) xb_gate_en ##1 !xb_gate_en);

  c_gate_busy_in_hold :
  cover property (@(posedge clk) disable iff (!rst_n) |line_busy && quiet_q > 1 && xb_gate_en);

  c_stale_read :
  cover property (@(posedge clk) disable iff (!rst_n) |(line_stale_q & line_reader_q));

  c_flush_reader :
  cover property (@(posedge clk) disable iff (!rst_n) rg_xip_flush && |line_reader_q);

  c_flush_pin :
  cover property (@(posedge clk) disable iff (!rst_n) rg_xip_flush && |line_pin_q);

  c_old_alloc :
  cover property (@(posedge clk) disable iff (!rst_n) s1_alloc && xp_bt_old);

  c_stale_revisit :
  cover property (@(posedge clk) disable iff (!rst_n) revisit && line_stale_q[first_idx_q]);

  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n) xb_xrq_valid && ad_xrq_ready && ad_xrq_drop);

  c_refused_fill :
  cover property (@(posedge clk) disable iff (!rst_n)
    xb_xrq_valid && ad_xrq_ready && ad_xrq_drop && !xb_xrq_prefetch);

  for (genvar i = 0; i < 8; i++) begin : g_stale_cover
    c_stale_alloc :
    cover property (@(posedge clk) disable iff (!rst_n) $rose(
        line_stale_q[i]
    ) && line_state_q[i] == LineAlloc);
    c_stale_fill :
    cover property (@(posedge clk) disable iff (!rst_n) $rose(
        line_stale_q[i]
    ) && line_state_q[i] == LineFill);
    c_stale_reader :
    cover property (@(posedge clk) disable iff (!rst_n) $rose(line_stale_q[i]) && line_reader_q[i]);
  end

endmodule

bind els_xip_buf els_xip_buf_chk u_chk (.*);
