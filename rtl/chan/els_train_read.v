// Pattern reads of the training engine: one read at a time for the sweeps or the short verify, and the round trip.
module els_train_read (
    clk,
    rst_n,
    rd_train,
    rd_verify,
    sw_rd_req,
    sw_rd_strobe,
    sw_rd_deskew,
    sw_rd_shift,
    vf_rd_req,
    vf_rd_strobe,
    vf_rd_deskew,
    tr_op_valid,
    tr_op_ready,
    tr_op_short,
    tr_op_strobe,
    tr_op_deskew,
    tr_cmp_shift,
    tr_res_valid,
    rd_sw_done,
    rd_vf_done,
    rd_rt_clear,
    rd_rt_take,
    sq_pat_start,
    phy_ck_en,
    phy_rx_valid,
    tr_rxdly_we,
    tr_rxdly
);

  `include "els_defs.vh"

  localparam [1:0] RT_IDLE = 2'd0;
  localparam [1:0] RT_ARM = 2'd1;
  localparam [1:0] RT_COUNT = 2'd2;
  localparam [RXDLY_W-1:0] RXDLY_MAX = {RXDLY_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire rd_train;  // a full training runs, so the sweeps own the reads
  input wire rd_verify;  // a short verify runs, so the verify owns the reads

  // REQUESTS, HELD UNTIL THE RESULT
  input wire sw_rd_req;
  input wire [STROBE_W-1:0] sw_rd_strobe;
  input wire [DESKEW_BUS_W-1:0] sw_rd_deskew;
  input wire [CMP_SHIFT_W-1:0] sw_rd_shift;
  input wire vf_rd_req;
  input wire [STROBE_W-1:0] vf_rd_strobe;
  input wire [DESKEW_BUS_W-1:0] vf_rd_deskew;

  // MAINTENANCE SLOT
  output wire tr_op_valid;
  input wire tr_op_ready;
  output wire tr_op_short;  // a verify read of PAT_PROBE_LEN bytes
  output wire [STROBE_W-1:0] tr_op_strobe;
  output wire [DESKEW_BUS_W-1:0] tr_op_deskew;
  output wire [CMP_SHIFT_W-1:0] tr_cmp_shift;
  input wire tr_res_valid;
  output wire rd_sw_done;
  output wire rd_vf_done;

  // ROUND TRIP
  input wire rd_rt_clear;  // a training starts
  input wire rd_rt_take;  // step 1 ends, so the last measurement is written
  input wire sq_pat_start;
  input wire phy_ck_en;
  input wire phy_rx_valid;
  output wire tr_rxdly_we;
  output wire [RXDLY_W-1:0] tr_rxdly;

  reg  rd_issued_q;  // the slot took the read, its result is owed

  wire rd_req = rd_verify ? vf_rd_req : (sw_rd_req && rd_train);
  wire rd_done = tr_res_valid && rd_issued_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_issued_q <= 1'b0;
    end else if (tr_op_valid && tr_op_ready) begin
      rd_issued_q <= 1'b1;
    end else if (tr_res_valid) begin
      rd_issued_q <= 1'b0;
    end
  end

  assign tr_op_valid  = rd_req && !rd_issued_q;
  assign tr_op_short  = rd_verify;
  assign tr_op_strobe = rd_verify ? vf_rd_strobe : sw_rd_strobe;
  assign tr_op_deskew = rd_verify ? vf_rd_deskew : sw_rd_deskew;
  assign tr_cmp_shift = rd_verify ? CMP_SHIFT_NONE : sw_rd_shift;
  assign rd_sw_done   = rd_done && !rd_verify;
  assign rd_vf_done   = rd_done && rd_verify;

  // ROUND TRIP
  // Measured on every training read from its first CA period to its first returned word.
  reg [1:0] rd_rt_state_q;
  reg [RXDLY_W-1:0] rd_rt_count_q;
  reg [RXDLY_W-1:0] rd_rxdly_q;
  reg rd_rt_have_q;
  reg rd_rxdly_we_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_rt_state_q <= RT_IDLE;
      rd_rt_count_q <= {RXDLY_W{1'b0}};
      rd_rxdly_q <= {RXDLY_W{1'b0}};
      rd_rt_have_q <= 1'b0;
      rd_rxdly_we_q <= 1'b0;
    end else begin
      rd_rxdly_we_q <= rd_rt_take && rd_rt_have_q;
      if (rd_rt_clear) begin
        rd_rt_have_q <= 1'b0;
      end
      case (rd_rt_state_q)
        RT_IDLE: begin
          if (sq_pat_start && rd_train) begin
            rd_rt_state_q <= RT_ARM;
          end
        end
        RT_ARM: begin
          if (phy_ck_en) begin
            rd_rt_count_q <= {{(RXDLY_W - 1) {1'b0}}, 1'b1};
            rd_rt_state_q <= RT_COUNT;
          end
        end
        RT_COUNT: begin
          if (phy_rx_valid) begin
            rd_rxdly_q <= rd_rt_count_q;
            rd_rt_have_q <= 1'b1;
            rd_rt_state_q <= RT_IDLE;
          end else if (rd_rt_count_q != RXDLY_MAX) begin
            rd_rt_count_q <= rd_rt_count_q + 1'b1;
          end
        end
        default: rd_rt_state_q <= RT_IDLE;
      endcase
    end
  end

  assign tr_rxdly_we = rd_rxdly_we_q;
  assign tr_rxdly = rd_rxdly_q;

endmodule
