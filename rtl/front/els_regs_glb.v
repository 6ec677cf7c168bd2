// Single registers of the register block: global page, error and interrupt, training start and predictor control.
module els_regs_glb (
    clk,
    rst_n,
    gl_wr_en,
    gl_addr,
    gl_wr_data,
    gl_wr_strb,
    gl_hit,
    gl_rd_addr,
    gl_rd_hit,
    gl_rd_data,
    gl_wr_err,
    gl_commit_wr,
    gl_mnt_start,
    gl_mnt_refuse,
    gl_mnt_next_cs,
    gl_mnt_next_kind,
    gl_mnt_next_tmpl,
    gl_mnt_cs,
    gl_mnt_kind,
    gl_mnt_tmpl,
    gl_mnt_busy,
    gl_pending,
    gl_send,
    ch_idle,
    rg_cs_en,
    rg_tr_start,
    gl_tr_refuse,
    gl_train,
    gl_tr_done,
    gl_tr_fail,
    gl_tr_verified,
    gl_tr_retrained,
    gl_sw_checked,
    gl_refused,
    tr_busy,
    tr_rxdly_we,
    tr_rxdly,
    dt_err,
    ch_timeout_evt,
    pm_close,
    pm_ack,
    pm_state,
    pm_retrained,
    pm_vf_fail_evt,
    pm_wake_err_evt,
    pd_valid,
    pd_src,
    pd_code,
    pd_value,
    irq,
    rg_ch_rxdly,
    rg_pf_depth,
    rg_wr_age,
    rg_wr_wmark,
    rg_pattern,
    rg_pwr_mode,
    rg_pwr_hold,
    rg_pd_en
);

  `include "els_defs.vh"
  `include "els_regmap.vh"

  localparam integer PATTERN_WORDS = 4;

  // WRITABLE BITS
  localparam [31:0] MASK_CTRL = 32'h0000_0003;
  localparam [31:0] MASK_SCHED = 32'h0000_0FFF;
  localparam [31:0] MASK_IRQ_EN = 32'h03FF_FFFF;
  localparam [31:0] MASK_CH = 32'h0000_001F;
  localparam [31:0] MASK_PWR_CTRL = 32'h0000_FF0F;
  localparam [31:0] MASK_PD_CTRL = 32'h0000_0001;

  input wire clk;
  input wire rst_n;

  // APB ACCESS
  input wire gl_wr_en;  // access phase of a write, out of reset
  input wire [APB_ADDR_W-1:2] gl_addr;  // word address
  input wire [APB_DATA_W-1:0] gl_wr_data;
  input wire [3:0] gl_wr_strb;
  output wire gl_hit;
  input wire [APB_ADDR_W-1:2] gl_rd_addr;  // word address held from the setup phase
  output wire gl_rd_hit;
  output reg [APB_DATA_W-1:0] gl_rd_data;
  input wire gl_wr_err;  // the write was refused in its setup phase

  // COMMIT AND MAINTENANCE OP WRITES
  output wire gl_commit_wr;
  output wire gl_mnt_start;
  output wire gl_mnt_refuse;
  output wire [CS_IDX_W-1:0] gl_mnt_next_cs;
  output wire [OP_KIND_W-1:0] gl_mnt_next_kind;
  output wire [TMPL_IDX_W-1:0] gl_mnt_next_tmpl;
  input wire [CS_IDX_W-1:0] gl_mnt_cs;
  input wire [OP_KIND_W-1:0] gl_mnt_kind;
  input wire [TMPL_IDX_W-1:0] gl_mnt_tmpl;
  input wire gl_mnt_busy;
  input wire [NUM_CS-1:0] gl_pending;
  input wire [NUM_CS-1:0] gl_send;
  input wire [NUM_CH-1:0] ch_idle;

  // TRAINING REQUESTS AND OUTCOMES PER CS
  input wire [NUM_CS-1:0] rg_cs_en;
  output wire [NUM_CS-1:0] rg_tr_start;
  output wire [NUM_CS-1:0] gl_tr_refuse;  // start for a disabled CS
  output wire [NUM_CS-1:0] gl_train;  // TRAIN.START, until that training ends
  input wire [NUM_CS-1:0] gl_tr_done;
  input wire [NUM_CS-1:0] gl_tr_fail;
  input wire [NUM_CS-1:0] gl_tr_verified;
  input wire [NUM_CS-1:0] gl_tr_retrained;
  input wire [NUM_CS-1:0] gl_sw_checked;  // the switch of the CS verified a stored set
  input wire [NUM_CS-1:0] gl_refused;
  input wire [NUM_CS-1:0] tr_busy;
  input wire [NUM_CH-1:0] tr_rxdly_we;
  input wire [NUM_CH*RXDLY_W-1:0] tr_rxdly;

  // EVENTS
  input wire [NUM_CS-1:0] dt_err;
  input wire [NUM_CH-1:0] ch_timeout_evt;
  input wire pm_close;
  input wire pm_ack;
  input wire [NUM_CS*PWR_STATE_W-1:0] pm_state;
  input wire [NUM_CS-1:0] pm_retrained;
  input wire [NUM_CS-1:0] pm_vf_fail_evt;
  input wire [NUM_CS-1:0] pm_wake_err_evt;

  // LAST PREDICTION
  input wire pd_valid;
  input wire pd_src;
  input wire [TEMP_W-1:0] pd_code;
  input wire [PRED_W-1:0] pd_value;

  // SETTINGS
  output wire irq;
  output wire [NUM_CH*RXDLY_W-1:0] rg_ch_rxdly;
  output wire [PF_DEPTH_W-1:0] rg_pf_depth;
  output wire [AGE_W-1:0] rg_wr_age;
  output wire [QUEUE_CNT_W-1:0] rg_wr_wmark;
  output wire [127:0] rg_pattern;
  output wire [NUM_CS-1:0] rg_pwr_mode;
  output wire [PWR_HOLD_W-1:0] rg_pwr_hold;
  output wire rg_pd_en;

  // ADDRESS DECODE
  localparam integer DEC_ID = 0;
  localparam integer DEC_CTRL = 1;
  localparam integer DEC_SCHED = 2;
  localparam integer DEC_COMMIT = 3;
  localparam integer DEC_STATUS = 4;
  localparam integer DEC_ERR = 5;
  localparam integer DEC_IRQ_EN = 6;
  localparam integer DEC_IRQ = 7;
  localparam integer DEC_MNT = 8;
  localparam integer DEC_CH0 = 9;
  localparam integer DEC_CH1 = 10;
  localparam integer DEC_PATTERN = 11;
  localparam integer DEC_TRAIN = 12;
  localparam integer DEC_PWR_CTRL = 13;
  localparam integer DEC_PWR_STATUS = 14;
  localparam integer DEC_PD_CTRL = 15;
  localparam integer DEC_PD_OUT = 16;
  localparam integer DEC_NUM = 17;

  function [DEC_NUM-1:0] decode;
    input [APB_ADDR_W-1:2] addr;
    reg [7:0] offset;
    reg page;
    begin
      offset = {addr[7:2], 2'b00};
      page = (addr[APB_ADDR_W-1:8] == REG_ID[APB_ADDR_W-1:8]);
      decode[DEC_ID] = page & (offset == REG_ID[7:0]);
      decode[DEC_CTRL] = page & (offset == REG_CTRL[7:0]);
      decode[DEC_SCHED] = page & (offset == REG_SCHED[7:0]);
      decode[DEC_COMMIT] = page & (offset == REG_COMMIT[7:0]);
      decode[DEC_STATUS] = page & (offset == REG_STATUS[7:0]);
      decode[DEC_ERR] = page & (offset == REG_ERR[7:0]);
      decode[DEC_IRQ_EN] = page & (offset == REG_IRQ_EN[7:0]);
      decode[DEC_IRQ] = page & (offset == REG_IRQ[7:0]);
      decode[DEC_MNT] = page & (offset == REG_MNT[7:0]);
      decode[DEC_CH0] = page & (offset == REG_CH0[7:0]);
      decode[DEC_CH1] = page & (offset == REG_CH1[7:0]);
      decode[DEC_PATTERN] = page & (offset[7:4] == REG_PATTERN[7:4]);
      decode[DEC_TRAIN] = page & (offset == REG_TRAIN[7:0]);
      decode[DEC_PWR_CTRL] = page & (offset == REG_PWR_CTRL[7:0]);
      decode[DEC_PWR_STATUS] = page & (offset == REG_PWR_STATUS[7:0]);
      decode[DEC_PD_CTRL] = (addr[APB_ADDR_W-1:2] == REG_PRED_CTRL[APB_ADDR_W-1:2]);
      decode[DEC_PD_OUT] = (addr[APB_ADDR_W-1:2] == REG_PRED_OUT[APB_ADDR_W-1:2]);
    end
  endfunction

  // Writes decode the live address, reads the copy held since the setup phase
  wire [DEC_NUM-1:0] gl_sel = decode(gl_addr);
  wire [DEC_NUM-1:0] gl_rd_sel = decode(gl_rd_addr);

  wire gl_sel_ctrl = gl_sel[DEC_CTRL];
  wire gl_sel_sched = gl_sel[DEC_SCHED];
  wire gl_sel_commit = gl_sel[DEC_COMMIT];
  wire gl_sel_err = gl_sel[DEC_ERR];
  wire gl_sel_irq_en = gl_sel[DEC_IRQ_EN];
  wire gl_sel_mnt = gl_sel[DEC_MNT];
  wire gl_sel_ch0 = gl_sel[DEC_CH0];
  wire gl_sel_ch1 = gl_sel[DEC_CH1];
  wire gl_sel_pattern = gl_sel[DEC_PATTERN];
  wire gl_sel_train = gl_sel[DEC_TRAIN];
  wire gl_sel_pwr_ctrl = gl_sel[DEC_PWR_CTRL];
  wire gl_sel_pd_ctrl = gl_sel[DEC_PD_CTRL];
  assign gl_hit = |gl_sel;
  assign gl_rd_hit = |gl_rd_sel;

  reg [APB_DATA_W-1:0] gl_ctrl_q;
  reg [APB_DATA_W-1:0] gl_sched_q;
  reg [APB_DATA_W-1:0] gl_irq_en_q;
  reg [APB_DATA_W-1:0] gl_ch0_q;
  reg [APB_DATA_W-1:0] gl_ch1_q;
  reg [APB_DATA_W-1:0] gl_pwr_ctrl_q;
  reg [APB_DATA_W-1:0] gl_pd_ctrl_q;
  reg [PATTERN_WORDS*APB_DATA_W-1:0] gl_pattern_q;
  reg [ERR_ALL_W-1:0] gl_err_q;
  reg gl_irq_q;
  reg [NUM_CS-1:0] gl_train_q;
  reg [NUM_CS-1:0] gl_train_ended_q;  // a training of the CS ended since the start
  reg [NUM_CS-1:0] gl_train_held_q;  // start held back by a sleep cycle
  reg [PRED_W-1:0] gl_pd_out_value_q;
  reg [TEMP_W-1:0] gl_pd_out_code_q;
  reg gl_pd_out_valid_q;

  wire [APB_DATA_W-1:0] gl_lanes = {
    {8{gl_wr_strb[3]}}, {8{gl_wr_strb[2]}}, {8{gl_wr_strb[1]}}, {8{gl_wr_strb[0]}}
  };

  function [APB_DATA_W-1:0] merge;
    input [APB_DATA_W-1:0] old_value;
    input [APB_DATA_W-1:0] new_value;
    input [APB_DATA_W-1:0] lanes;
    input [APB_DATA_W-1:0] mask;
    begin
      merge = (old_value & ~(lanes & mask)) | (new_value & lanes & mask);
    end
  endfunction

  // MAINTENANCE OP REGISTER
  reg [APB_DATA_W-1:0] gl_mnt_word;
  always @(*) begin
    gl_mnt_word = {APB_DATA_W{1'b0}};
    gl_mnt_word[MNT_CS_LSB+:CS_IDX_W] = gl_mnt_cs;
    gl_mnt_word[MNT_KIND_LSB+:OP_KIND_W] = gl_mnt_kind;
    gl_mnt_word[MNT_TMPL_LSB+:TMPL_IDX_W] = gl_mnt_tmpl;
    gl_mnt_word[MNT_BUSY] = gl_mnt_busy;
  end

  assign gl_mnt_next_cs   = gl_wr_strb[0] ? gl_wr_data[MNT_CS_LSB+:CS_IDX_W] : gl_mnt_cs;
  assign gl_mnt_next_kind = gl_wr_strb[0] ? gl_wr_data[MNT_KIND_LSB+:OP_KIND_W] : gl_mnt_kind;
  assign gl_mnt_next_tmpl = gl_wr_strb[1] ? gl_wr_data[MNT_TMPL_LSB+:TMPL_IDX_W] : gl_mnt_tmpl;
  wire gl_mnt_kind_ok = (gl_mnt_next_kind == OP_REG) | (gl_mnt_next_kind == OP_WAKE);

  // An enabled CS may have traffic queued, so its device is reconfigured through a
  // commit, which drains first. A pending commit counts as enabled, because it can
  // apply between the setup and access phases of this write.
  wire gl_mnt_cs_open = ~rg_cs_en[gl_mnt_next_cs] & ~gl_pending[gl_mnt_next_cs];

  // An MNT write while busy, naming another op kind, or for an enabled CS is refused
  assign gl_mnt_refuse = gl_sel_mnt &
      (gl_mnt_busy | ((|gl_wr_strb) & ~(gl_mnt_kind_ok & gl_mnt_cs_open)));
  assign gl_mnt_start = gl_wr_en & gl_sel_mnt & ~gl_wr_err & (|gl_wr_strb);
  assign gl_commit_wr = gl_wr_en & gl_sel_commit & gl_wr_strb[0];

  // TRAINING REQUESTS
  wire gl_train_wr = gl_wr_en & gl_sel_train & gl_wr_strb[0];
  wire [NUM_CS-1:0] gl_train_req = gl_train_wr ? (gl_wr_data[TRAIN_START_LSB+:NUM_CS] |
      {NUM_CS{gl_wr_data[TRAIN_ALL]}} & rg_cs_en) : {NUM_CS{1'b0}};
  assign rg_tr_start  = gl_train_req & rg_cs_en;
  assign gl_tr_refuse = gl_train_req & ~rg_cs_en;

  // The bit clears at a training end only once the engine has nothing queued or running for
  // the CS, because a start during a training queues one more. A start during a sleep cycle is
  // held outside tr_busy until the cycle after the wake, so it keeps the bit until then.
  wire [NUM_CS-1:0] gl_train_end = (gl_tr_done | gl_tr_fail) & ~gl_tr_verified;
  wire [NUM_CS-1:0] gl_train_clr = (gl_train_end | gl_train_ended_q) & ~tr_busy & ~gl_train_held_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gl_train_q <= {NUM_CS{1'b0}};
      gl_train_ended_q <= {NUM_CS{1'b0}};
      gl_train_held_q <= {NUM_CS{1'b0}};
    end else begin
      gl_train_q <= (gl_train_q & ~gl_train_clr) | rg_tr_start;
      gl_train_ended_q <= (gl_train_ended_q | gl_train_end) & ~gl_train_clr & ~rg_tr_start;
      gl_train_held_q <= (gl_train_held_q | rg_tr_start) & {NUM_CS{pm_close}};
    end
  end

  // ERROR STATUS, SET WINS OVER CLEAR
  // A switch to a set that was not VALID trains without a verify, so only a switch that
  // verified a stored set reports a failed verify here. Wake verifies report through the
  // power manager.
  wire [NUM_CS-1:0] gl_sw_retrained = gl_tr_retrained & gl_sw_checked;
  wire [NUM_CS-1:0] gl_verify_fail = ((gl_tr_done | gl_tr_fail) & gl_sw_retrained) | pm_vf_fail_evt;
  wire [NUM_CS-1:0] gl_train_ok = gl_tr_done & ~gl_tr_verified;
  wire [NUM_CS-1:0] gl_unusable = (gl_tr_fail & gl_sw_retrained) | pm_wake_err_evt;
  wire [ERR_ALL_W-1:0] gl_err_set = {
    gl_train_ok,
    gl_unusable,
    gl_verify_fail,
    dt_err,
    gl_tr_fail | gl_tr_refuse,
    gl_refused,
    ch_timeout_evt
  };
  wire [ERR_ALL_W-1:0] gl_err_clr = (gl_wr_en & gl_sel_err) ?
      (gl_wr_data[ERR_ALL_W-1:0] & gl_lanes[ERR_ALL_W-1:0]) : {ERR_ALL_W{1'b0}};
  wire [ERR_ALL_W-1:0] gl_irq_status = gl_err_q & gl_irq_en_q[ERR_ALL_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gl_err_q <= {ERR_ALL_W{1'b0}};
      gl_irq_q <= 1'b0;
    end else begin
      gl_err_q <= (gl_err_q & ~gl_err_clr) | gl_err_set;
      gl_irq_q <= |gl_irq_status;
    end
  end

  // REGISTER WRITES
  integer word;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gl_ctrl_q <= RST_CTRL;
      gl_sched_q <= RST_SCHED;
      gl_irq_en_q <= 32'h0000_0000;
      gl_pwr_ctrl_q <= RST_PWR_CTRL;
      gl_pd_ctrl_q <= 32'h0000_0000;
      gl_pattern_q <= {(PATTERN_WORDS * APB_DATA_W) {1'b0}};
    end else if (gl_wr_en) begin
      if (gl_sel_ctrl) gl_ctrl_q <= merge(gl_ctrl_q, gl_wr_data, gl_lanes, MASK_CTRL);
      if (gl_sel_sched) gl_sched_q <= merge(gl_sched_q, gl_wr_data, gl_lanes, MASK_SCHED);
      if (gl_sel_irq_en) gl_irq_en_q <= merge(gl_irq_en_q, gl_wr_data, gl_lanes, MASK_IRQ_EN);
      if (gl_sel_pwr_ctrl)
        gl_pwr_ctrl_q <= merge(gl_pwr_ctrl_q, gl_wr_data, gl_lanes, MASK_PWR_CTRL);
      if (gl_sel_pd_ctrl) gl_pd_ctrl_q <= merge(gl_pd_ctrl_q, gl_wr_data, gl_lanes, MASK_PD_CTRL);
      for (word = 0; word < PATTERN_WORDS; word = word + 1) begin
        if (gl_sel_pattern && (gl_addr[3:2] == word[1:0])) begin
          gl_pattern_q[word*APB_DATA_W+:APB_DATA_W] <=
              merge(gl_pattern_q[word*APB_DATA_W+:APB_DATA_W], gl_wr_data, gl_lanes, 32'hFFFF_FFFF);
        end
      end
    end
  end

  // RECEIVE DELAYS, THE TRAINING'S MEASUREMENT WINS A CLASH
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gl_ch0_q <= RST_CH;
      gl_ch1_q <= RST_CH;
    end else begin
      if (tr_rxdly_we[0]) begin
        gl_ch0_q <= {{(APB_DATA_W - RXDLY_W) {1'b0}}, tr_rxdly[0+:RXDLY_W]};
      end else if (gl_wr_en && gl_sel_ch0) begin
        gl_ch0_q <= merge(gl_ch0_q, gl_wr_data, gl_lanes, MASK_CH);
      end
      if (tr_rxdly_we[1]) begin
        gl_ch1_q <= {{(APB_DATA_W - RXDLY_W) {1'b0}}, tr_rxdly[RXDLY_W+:RXDLY_W]};
      end else if (gl_wr_en && gl_sel_ch1) begin
        gl_ch1_q <= merge(gl_ch1_q, gl_wr_data, gl_lanes, MASK_CH);
      end
    end
  end

  // LAST PREDICTION FROM A SENSOR CODE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gl_pd_out_value_q <= {PRED_W{1'b0}};
      gl_pd_out_code_q  <= {TEMP_W{1'b0}};
      gl_pd_out_valid_q <= 1'b0;
    end else if (pd_valid && !pd_src) begin
      gl_pd_out_value_q <= pd_value;
      gl_pd_out_code_q  <= pd_code;
      gl_pd_out_valid_q <= 1'b1;
    end
  end

  // READ MULTIPLEXER
  always @(*) begin
    gl_rd_data = {APB_DATA_W{1'b0}};
    if (gl_rd_sel[DEC_PD_CTRL]) begin
      gl_rd_data = gl_pd_ctrl_q;
    end else if (gl_rd_sel[DEC_PD_OUT]) begin
      gl_rd_data[PRED_W-1:0] = gl_pd_out_value_q;
      gl_rd_data[PRED_W+:TEMP_W] = gl_pd_out_code_q;
      gl_rd_data[APB_DATA_W-1] = gl_pd_out_valid_q;
    end else if (gl_rd_sel[DEC_PATTERN]) begin
      gl_rd_data = gl_pattern_q[gl_rd_addr[3:2]*APB_DATA_W+:APB_DATA_W];
    end else if (gl_rd_sel[DEC_ID]) begin
      gl_rd_data = ID_VALUE;
    end else if (gl_rd_sel[DEC_CTRL]) begin
      gl_rd_data = gl_ctrl_q;
    end else if (gl_rd_sel[DEC_SCHED]) begin
      gl_rd_data = gl_sched_q;
    end else if (gl_rd_sel[DEC_COMMIT]) begin
      gl_rd_data[COMMIT_CS_LSB+:NUM_CS]   = gl_pending;
      gl_rd_data[COMMIT_SEND_LSB+:NUM_CS] = gl_send;
    end else if (gl_rd_sel[DEC_STATUS]) begin
      gl_rd_data[STATUS_IDLE_LSB+:NUM_CH] = ch_idle;
      gl_rd_data[STATUS_MNT_BUSY] = gl_mnt_busy;
      gl_rd_data[STATUS_TRAIN_BUSY] = |tr_busy;
    end else if (gl_rd_sel[DEC_ERR]) begin
      gl_rd_data[ERR_ALL_W-1:0] = gl_err_q;
    end else if (gl_rd_sel[DEC_IRQ_EN]) begin
      gl_rd_data = gl_irq_en_q;
    end else if (gl_rd_sel[DEC_IRQ]) begin
      gl_rd_data[ERR_ALL_W-1:0] = gl_irq_status;
    end else if (gl_rd_sel[DEC_MNT]) begin
      gl_rd_data = gl_mnt_word;
    end else if (gl_rd_sel[DEC_CH0]) begin
      gl_rd_data = gl_ch0_q;
    end else if (gl_rd_sel[DEC_CH1]) begin
      gl_rd_data = gl_ch1_q;
    end else if (gl_rd_sel[DEC_TRAIN]) begin
      gl_rd_data[TRAIN_START_LSB+:NUM_CS] = gl_train_q;
    end else if (gl_rd_sel[DEC_PWR_CTRL]) begin
      gl_rd_data = gl_pwr_ctrl_q;
    end else if (gl_rd_sel[DEC_PWR_STATUS]) begin
      gl_rd_data[PWRS_STATE_LSB+:NUM_CS*PWR_STATE_W] = pm_state;
      gl_rd_data[PWRS_ACK] = pm_ack;
      gl_rd_data[PWRS_RETRAINED_LSB+:NUM_CS] = pm_retrained;
    end
  end

  // OUTPUTS
  assign gl_train = gl_train_q;
  assign irq = gl_irq_q;
  assign rg_pd_en = gl_pd_ctrl_q[0];
  assign rg_pf_depth = gl_ctrl_q[CTRL_PF_DEPTH_LSB+:PF_DEPTH_W];
  assign rg_wr_age = gl_sched_q[SCHED_WR_AGE_LSB+:AGE_W];
  assign rg_wr_wmark = gl_sched_q[SCHED_WMARK_LSB+:QUEUE_CNT_W];
  assign rg_ch_rxdly = {gl_ch1_q[CH_RXDLY_LSB+:RXDLY_W], gl_ch0_q[CH_RXDLY_LSB+:RXDLY_W]};
  assign rg_pattern = gl_pattern_q;
  assign rg_pwr_mode = gl_pwr_ctrl_q[PWR_MODE_LSB+:NUM_CS];
  assign rg_pwr_hold = gl_pwr_ctrl_q[PWR_HOLD_LSB+:PWR_HOLD_W];

endmodule
