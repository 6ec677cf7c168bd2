// Assertions for the channel wrapper: datapath clock gate, burst codes and pattern read codes.
module els_chan_chk (
    clk,
    rst_n,
    sc_idle,
    sq_idle,
    rp_drained,
    wb_load,
    wb_push,
    wb_ready,
    wb_empty,
    rb_empty,
    rb_pop,
    sq_rp_push,
    sq_wp_push,
    phy_rx_valid,
    rp_push,
    rp_rel_valid,
    rp_cmp_valid,
    rp_cpl_valid,
    rp_timeout,
    xw_valid,
    ch_gate_en,
    sc_op_valid,
    sq_op_ready,
    sc_op_kind,
    dt_op_valid,
    dt_op_ready,
    phy_ck_en,
    phy_cs_n,
    phy_strobe_code,
    phy_deskew_code,
    sq_desc_kind,
    dt_strobe,
    dt_deskew,
    ch_code_we,
    ch_code_strobe,
    ch_code_deskew,
    tr_ld_valid,
    tr_ld_shift,
    tr_ld_cs,
    tr_ld_strobe,
    tr_ld_deskew
);

  `include "els_defs.vh"

  localparam integer OWED_W = 8;
  localparam integer CODES_W = STROBE_W + DESKEW_BUS_W;
  localparam integer LAND_W = 3;
  localparam [LAND_W-1:0] LAND_MAX = 3;  // cycles from a decision to the live codes

  input logic clk;
  input logic rst_n;
  input logic sc_idle;
  input logic sq_idle;
  input logic rp_drained;
  input logic wb_load;
  input logic wb_push;
  input logic wb_ready;
  input logic wb_empty;
  input logic rb_empty;
  input logic rb_pop;
  input logic sq_rp_push;
  input logic sq_wp_push;
  input logic phy_rx_valid;
  input logic rp_push;
  input logic rp_rel_valid;
  input logic rp_cmp_valid;
  input logic rp_cpl_valid;
  input logic rp_timeout;
  input logic xw_valid;
  input logic ch_gate_en;
  input logic sc_op_valid;
  input logic sq_op_ready;
  input logic [OP_KIND_W-1:0] sc_op_kind;
  input logic dt_op_valid;
  input logic dt_op_ready;
  input logic phy_ck_en;
  input logic [CS_PER_CH-1:0] phy_cs_n;
  input logic [STROBE_W-1:0] phy_strobe_code;
  input logic [DESKEW_BUS_W-1:0] phy_deskew_code;
  input logic [OP_KIND_W-1:0] sq_desc_kind;
  input logic [CS_PER_CH*STROBE_W-1:0] dt_strobe;
  input logic [CS_PER_CH*DESKEW_BUS_W-1:0] dt_deskew;
  input logic [CS_PER_CH-1:0] ch_code_we;
  input logic [STROBE_W-1:0] ch_code_strobe;
  input logic [DESKEW_BUS_W-1:0] ch_code_deskew;
  input logic tr_ld_valid;
  input logic tr_ld_shift;
  input logic tr_ld_cs;
  input logic [STROBE_W-1:0] tr_ld_strobe;
  input logic [DESKEW_BUS_W-1:0] tr_ld_deskew;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // GATE OPEN WHILE THE CHANNEL HAS WORK
  a_gate_queue :
  assert property (!sc_idle |-> ch_gate_en);
  a_gate_op :
  assert property (!sq_idle || !rp_drained |-> ch_gate_en);
  a_gate_buffers :
  assert property (wb_push || rb_pop |-> ch_gate_en);
  a_gate_stored :
  assert property (!wb_empty || !rb_empty |-> ch_gate_en);

  // GATE OPEN A CYCLE BEFORE A DESCRIPTOR PUSH
  a_gate_ahead :
  assert property (sq_rp_push || sq_wp_push |-> $past(ch_gate_en));

  // WRITE WORDS ANNOUNCED A CYCLE AHEAD
  // The port may push without a new announcement only a word that waited for a full buffer.
  a_load_ahead :
  assert property (wb_push |-> $past(wb_load || !wb_ready));

  // PHY RETURN AND READ PATH PULSES
  // A returned word is taken into the read path's input stage, which needs one more edge to
  // clear. Every read path output pulse needs the edge that ends it. Only words of periods
  // emitted since reset are waited for. A word of a burst that reset cut may come back after
  // reset and is dropped with the gate closed.
  logic [OWED_W-1:0] out_q;  // periods emitted since reset whose word has not returned
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_q <= '0;
    end else begin
      case ({
        phy_ck_en, phy_rx_valid
      })
        2'b10:   out_q <= out_q + 1'b1;
        2'b01:   if (out_q != '0) out_q <= out_q - 1'b1;
        default: out_q <= out_q;
      endcase
    end
  end

  a_gate_return :
  assert property (phy_rx_valid && (out_q != '0) |-> ch_gate_en ##1 ch_gate_en);
  a_words_counted :
  assert property (out_q != '1);
  c_stray_word :
  cover property (phy_rx_valid && (out_q == '0) && !ch_gate_en);
  a_gate_pulses :
  assert property (rp_push || rp_rel_valid || rp_cmp_valid || rp_cpl_valid || rp_timeout || xw_valid
                   |-> ch_gate_en);

  // CODES OF EACH CS
  // A firmware write belongs to the CS from the edge at which the register block takes it, and
  // a load from the edge at which the load stage takes it (tr_ld_valid). Either may reach the
  // tracker's live codes later, so the codes a CS has are the decided ones until they land, and
  // the live codes otherwise. A verify move only queues an apply, which counts as a tracker
  // move here.
  wire [CS_PER_CH-1:0] load_now = {CS_PER_CH{tr_ld_valid && !tr_ld_shift}} &
      {tr_ld_cs, !tr_ld_cs};
  logic [CS_PER_CH-1:0] want_q;  // a decided change has not reached the live codes
  logic [CODES_W-1:0] want_codes_q[CS_PER_CH];
  logic [LAND_W-1:0] want_age_q[CS_PER_CH];
  logic [CODES_W-1:0] cs_codes[CS_PER_CH];
  logic [CODES_W-1:0] cs_codes_q[CS_PER_CH];  // as they were in the cycle before

  for (genvar c = 0; c < CS_PER_CH; c++) begin : g_codes
    wire [CODES_W-1:0] live = {dt_strobe[c*STROBE_W+:STROBE_W], dt_deskew[c*DESKEW_BUS_W+:DESKEW_BUS_W]};
    assign cs_codes[c] = load_now[c] ? {tr_ld_strobe, tr_ld_deskew} :
        (want_q[c] ? want_codes_q[c] : live);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        want_q[c] <= 1'b0;
        want_codes_q[c] <= '0;
        want_age_q[c] <= '0;
        cs_codes_q[c] <= '0;
      end else begin
        cs_codes_q[c] <= cs_codes[c];
        if (load_now[c]) begin
          want_q[c] <= 1'b1;
          want_codes_q[c] <= {tr_ld_strobe, tr_ld_deskew};
          want_age_q[c] <= '0;
        end else if (ch_code_we[c]) begin
          want_q[c] <= 1'b1;
          want_codes_q[c] <= {ch_code_strobe, ch_code_deskew};
          want_age_q[c] <= '0;
        end else if (want_q[c] && (live == want_codes_q[c])) begin
          want_q[c] <= 1'b0;
        end else if (want_q[c]) begin
          want_age_q[c] <= want_age_q[c] + 1'b1;
        end
      end
    end

    a_codes_land :
    assert property (want_q[c] |-> want_age_q[c] < LAND_MAX);
  end

  // CODES AT THE START OF A BURST
  // Every burst but a pattern read starts with the codes its CS has in the cycle before CS#
  // falls, counting every write and load decided by then.
  wire burst_low = !(&phy_cs_n);
  wire burst_cs = phy_cs_n[0];
  wire live_burst = (sq_desc_kind != OP_PAT) && (sq_desc_kind != OP_WAKE);
  a_live_codes :
  assert property (burst_low && !$past(
      burst_low
  ) && live_burst |-> {phy_strobe_code, phy_deskew_code} == cs_codes_q[burst_cs]);

  // PATTERN READ CODES
  // A pattern read, and so every ladder probe, owns the codes at the PHY from the cycle after
  // the sequencer takes it until its last word has returned. The words are counted here from
  // the CK periods at the PHY, apart from the sequencer's own count.
  wire pat_start = sc_op_valid && sq_op_ready && (sc_op_kind == OP_PAT);
  logic pat_q;
  logic probe_q;  // the read in flight is a tracker probe
  logic probe_taken_q;  // the slot gave a probe to the scheduler
  logic low_seen_q;
  logic [OWED_W-1:0] owed_q;
  wire pat_over = low_seen_q && (&phy_cs_n) && !phy_ck_en && (owed_q == '0);
  wire pat_active = pat_q && !pat_over;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pat_q <= 1'b0;
      probe_q <= 1'b0;
      probe_taken_q <= 1'b0;
      low_seen_q <= 1'b0;
      owed_q <= '0;
    end else begin
      if (dt_op_valid && dt_op_ready) begin
        probe_taken_q <= 1'b1;
      end else if (pat_start) begin
        probe_taken_q <= 1'b0;
      end
      if (pat_start) begin
        pat_q <= 1'b1;
        probe_q <= probe_taken_q;
        low_seen_q <= 1'b0;
        owed_q <= '0;
      end else if (pat_q) begin
        if (pat_over) begin
          pat_q <= 1'b0;
        end
        if (!(&phy_cs_n)) begin
          low_seen_q <= 1'b1;
        end
        case ({
          phy_ck_en, phy_rx_valid
        })
          2'b10:   owed_q <= owed_q + 1'b1;
          2'b01:   if (owed_q != '0) owed_q <= owed_q - 1'b1;
          default: owed_q <= owed_q;
        endcase
      end
    end
  end

  a_pattern_codes_held :
  assert property (pat_active && !$past(
      pat_start
  ) |-> $stable(
      phy_strobe_code
  ) && $stable(
      phy_deskew_code
  ));
  a_pattern_no_next_op :
  assert property (pat_active |-> !(sc_op_valid && sq_op_ready));
  a_pattern_words_counted :
  assert property (pat_q |-> owed_q != '1);
  c_probe_words_owed :
  cover property (pat_active && probe_q && (&phy_cs_n) && (owed_q != '0));
  c_probe_then_op :
  cover property (pat_q && probe_q && pat_over ##[1:40] sc_op_valid && sq_op_ready);

endmodule

bind els_chan els_chan_chk u_chk (.*);
