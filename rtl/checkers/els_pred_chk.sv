// Assertions for the drift predictor pipeline, its requests and its clock gate.
module els_pred_chk (
    clk,
    rst_n,
    temp_valid,
    temp_code,
    rg_pd_en,
    rg_pd_we,
    rg_pd_re,
    rg_pd_addr,
    dt_pd_req,
    pd_req_ready,
    pd_valid,
    pd_src,
    pd_code,
    pd_reload,
    pd_last_code,
    pd_gate_en,
    pd_en_q,
    pd_take,
    pd_take_sensor,
    pd_take_ch,
    pd_valid_s0,
    pd_valid_s1,
    pd_valid_s2,
    pd_valid_s3,
    pd_valid_s4,
    pd_valid_s5,
    pd_valid_s6,
    pd_valid_s7,
    pd_tb_we_q,
    pd_tb_re_q,
    pd_in_cell1,
    pd_in_cell2,
    pd_in_seg
);

  `include "els_defs.vh"
  `include "els_regmap.vh"

  localparam integer LATENCY = 9;  // sensor or request taken to broadcast
  localparam [APB_ADDR_W-1:0] OFFSET_CELL1 = REG_PRED_CELL1 - REG_PRED_BASE;
  localparam [APB_ADDR_W-1:0] OFFSET_END = REG_PRED_END - REG_PRED_BASE;
  localparam [PD_ADDR_W-1:0] WORD_CELL1 = OFFSET_CELL1[PD_ADDR_W+1:2];
  localparam [PD_ADDR_W-1:0] WORD_END = OFFSET_END[PD_ADDR_W+1:2];

  input logic clk;
  input logic rst_n;
  input logic temp_valid;
  input logic [TEMP_W-1:0] temp_code;
  input logic rg_pd_en;
  input logic rg_pd_we;
  input logic rg_pd_re;
  input logic [PD_ADDR_W-1:0] rg_pd_addr;
  input logic [NUM_CH-1:0] dt_pd_req;
  input logic [NUM_CH-1:0] pd_req_ready;
  input logic pd_valid;
  input logic pd_src;
  input logic [TEMP_W-1:0] pd_code;
  input logic pd_reload;
  input logic [TEMP_W-1:0] pd_last_code;
  input logic pd_gate_en;
  input logic pd_en_q;
  input logic pd_take;
  input logic pd_take_sensor;
  input logic [NUM_CH-1:0] pd_take_ch;
  input logic pd_valid_s0;
  input logic pd_valid_s1;
  input logic pd_valid_s2;
  input logic pd_valid_s3;
  input logic pd_valid_s4;
  input logic pd_valid_s5;
  input logic pd_valid_s6;
  input logic pd_valid_s7;
  input logic pd_tb_we_q;
  input logic pd_tb_re_q;
  input logic pd_in_cell1;
  input logic pd_in_cell2;
  input logic pd_in_seg;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire table_addr = (rg_pd_addr >= WORD_CELL1) && (rg_pd_addr < WORD_END);
  wire table_access_q = (pd_tb_we_q || pd_tb_re_q) && (pd_in_cell1 || pd_in_cell2 || pd_in_seg);
  wire pipe_busy = pd_valid_s0 || pd_valid_s1 || pd_valid_s2 || pd_valid_s3 || pd_valid_s4 ||
      pd_valid_s5 || pd_valid_s6 || pd_valid_s7;

  wire channel_asks = dt_pd_req != '0;

  // ENABLE AS THE PREDICTOR SEES IT
  // PRED_CTRL.EN reaches the pipeline one cycle after the register block gives it.
  logic model_en_q;
  logic model_en_prev_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_en_q <= 1'b0;
      model_en_prev_q <= 1'b0;
    end else begin
      model_en_q <= rg_pd_en;
      model_en_prev_q <= model_en_q;
    end
  end

  // SENSOR CODES IN FLIGHT
  // A code taken while enabled is dropped by the model when the enable falls before its answer.
  logic [LATENCY-1:0] flight_valid_q;
  logic [LATENCY*TEMP_W-1:0] flight_code_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_valid_q <= '0;
      flight_code_q  <= '0;
    end else begin
      flight_valid_q <= {
        flight_valid_q[LATENCY-2:0] & {(LATENCY - 1) {model_en_q}}, model_en_q && temp_valid
      };
      flight_code_q <= {flight_code_q[(LATENCY-1)*TEMP_W-1:0], temp_code};
    end
  end
  wire sensor_due = flight_valid_q[LATENCY-1];
  wire [TEMP_W-1:0] sensor_due_code = flight_code_q[(LATENCY-1)*TEMP_W+:TEMP_W];

  // REQUESTS
  a_one_take :
  assert property ($onehot0({pd_take_sensor, pd_take_ch}));
  a_no_ready_disabled :
  assert property (!pd_en_q |-> pd_req_ready == '0);
  // Every sensor code is answered with its own code after exactly the latency, so none waits
  // or is replaced, and no sensor answer appears without a code.
  a_sensor_at_once :
  assert property (sensor_due |-> pd_valid && !pd_src && pd_code == sensor_due_code);
  a_sensor_only_code :
  assert property (pd_valid && !pd_src |-> sensor_due);
  a_channels_wait :
  assert property (temp_valid |-> pd_req_ready == '0);
  a_channel_served :
  assert property (pd_en_q && !temp_valid && channel_asks |-> pd_take_ch != '0);

  // PIPELINE
  a_latency :
  assert property (pd_take ##1 pd_en_q [* (LATENCY - 1)] |=> pd_valid);
  a_no_spurious :
  assert property (pd_valid |-> $past(pd_take, LATENCY));
  a_src_sensor :
  assert property (pd_valid && !pd_src |-> $past(pd_take_sensor, LATENCY));
  a_sensor_latency :
  assert property (pd_en_q && temp_valid ##1 pd_en_q [* (LATENCY - 1)] |=> pd_valid && !pd_src);

  // ENABLE
  // One reload pulse for each rise of the enable, and none otherwise
  a_reload_rise :
  assert property (pd_reload == (model_en_q && !model_en_prev_q));
  a_reload_pulse :
  assert property (pd_reload |=> !pd_reload);
  // The flops leave reset one edge after rst_n rises, so the first edge is not judged
  logic chk_live_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) chk_live_q <= 1'b0;
    else chk_live_q <= 1'b1;
  end
  a_last_code :
  assert property (chk_live_q && temp_valid |=> pd_last_code == $past(temp_code));

  // TABLE ACCESS ONLY WHILE DISABLED
  a_table_disabled :
  assert property ((rg_pd_we || rg_pd_re) && table_addr |-> !rg_pd_en);
  a_table_port_free :
  assert property (table_access_q |-> !pd_en_q);

  // CLOCK GATE
  a_gate_pipe :
  assert property (pipe_busy |-> pd_gate_en);
  a_gate_table :
  assert property (pd_tb_we_q || pd_tb_re_q |-> pd_gate_en);

  // COVERAGE
  c_channels_collide :
  cover property (dt_pd_req == '1 && pd_en_q && !temp_valid);
  c_sensor_over_channel :
  cover property (pd_take_sensor && channel_asks);
  c_sensor_run_over_channel :
  cover property (pd_take_sensor && channel_asks ##1 pd_take_sensor && channel_asks);
  c_disable_in_flight :
  cover property (pipe_busy && !pd_en_q);

endmodule

bind els_pred els_pred_chk u_chk (.*);
