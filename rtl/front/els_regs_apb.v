// APB4 slave timing of the register block: write strobe, read wait states, read data and PSLVERR.
module els_regs_apb (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    ap_addr,
    prdata,
    pready,
    pslverr,
    ap_mapped,
    ap_refuse,
    ap_tab_err,
    ap_tab_rd,
    ap_rd_addr,
    ap_rd_mapped,
    ap_rd_tab_err,
    ap_rd_tab_rd,
    ap_rd_data,
    pd_rdata,
    ap_wr,
    ap_wr_err,
    ap_tab_re
);

  `include "els_defs.vh"

  input wire clk;
  input wire rst_n;

  // APB4
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [APB_ADDR_W-1:2] ap_addr;  // word address
  output wire [APB_DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;

  // DECODE OF THE ADDRESSED REGISTER
  input wire ap_mapped;
  input wire ap_refuse;  // the addressed register refuses this write
  input wire ap_tab_err;  // predictor table access not allowed now
  input wire ap_tab_rd;  // predictor table read

  // READ DECODE FROM THE REGISTERED ADDRESS
  output wire [APB_ADDR_W-1:2] ap_rd_addr;
  input wire ap_rd_mapped;
  input wire ap_rd_tab_err;
  input wire ap_rd_tab_rd;
  input wire [APB_DATA_W-1:0] ap_rd_data;
  input wire [APB_DATA_W-1:0] pd_rdata;  // two cycles after ap_tab_re, held

  // STROBES
  output wire ap_wr;
  output wire ap_wr_err;
  output wire ap_tab_re;

  reg ap_rd_done_q;  // read data registered, access completes this cycle
  reg [APB_DATA_W-1:0] ap_prdata_q;
  reg ap_rd_err_q;
  reg ap_wr_err_q;
  reg ap_live_q;  // out of reset, so the port may complete transfers
  reg ap_tab_rd1_q;  // predictor table read in flight
  reg ap_tab_rd2_q;
  reg [APB_ADDR_W-1:2] ap_addr_q;  // address of the transfer in progress
  reg ap_held_q;  // ap_addr_q holds the address of this transfer

  wire ap_setup = psel & ~penable;
  wire ap_access = psel & penable;

  // Predictor tables sit in RAM with two cycles of read latency, so their read is
  // started in the setup phase and completes with two wait states.
  wire ap_tab_re_s = ap_setup & ap_tab_rd;
  wire ap_rd_start = ap_access & ~pwrite & ~ap_rd_done_q & ~ap_rd_tab_rd & ap_held_q;

  // Hold the address from the setup phase and decode reads from this copy, because
  // the input delay of the port leaves too little of the cycle for the decode and
  // the read mux. The data is still taken in the first access cycle. A transfer whose
  // setup phase fell in reset has its address taken in its first access cycle instead,
  // and its read waits one cycle more.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ap_addr_q <= {(APB_ADDR_W - 2) {1'b0}};
      ap_held_q <= 1'b0;
    end else if (ap_setup || (ap_access && !ap_held_q)) begin
      ap_addr_q <= ap_addr;
      ap_held_q <= 1'b1;
    end else if (ap_access && pready) begin
      ap_held_q <= 1'b0;
    end
  end

  // READ DATA, ONE WAIT STATE, TWO FOR THE PREDICTOR TABLES
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ap_rd_done_q <= 1'b0;
      ap_prdata_q  <= {APB_DATA_W{1'b0}};
      ap_rd_err_q  <= 1'b0;
      ap_tab_rd1_q <= 1'b0;
      ap_tab_rd2_q <= 1'b0;
    end else begin
      ap_tab_rd1_q <= ap_tab_re_s;
      ap_tab_rd2_q <= ap_tab_rd1_q;
      ap_rd_done_q <= ap_rd_start | ap_tab_rd2_q;
      if (ap_rd_start) begin
        ap_prdata_q <= (ap_rd_mapped & ~ap_rd_tab_err) ? ap_rd_data : {APB_DATA_W{1'b0}};
        ap_rd_err_q <= ~ap_rd_mapped | ap_rd_tab_err;
      end else if (ap_tab_rd2_q) begin
        ap_prdata_q <= pd_rdata;
        ap_rd_err_q <= 1'b0;
      end
    end
  end

  // Address and data are stable from the setup phase, so the write error is
  // decided there and PSLVERR leaves a flop in the access phase.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ap_wr_err_q <= 1'b0;
    end else if (ap_setup) begin
      ap_wr_err_q <= ~ap_mapped | ap_refuse | ap_tab_err;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ap_live_q <= 1'b0;
    end else begin
      ap_live_q <= 1'b1;
    end
  end

  // OUTPUTS
  assign prdata = ap_prdata_q;
  assign pready = (pwrite & ap_live_q) | ap_rd_done_q;
  assign pslverr = pwrite ? (ap_access & ap_wr_err_q) : (ap_rd_done_q & ap_rd_err_q);
  assign ap_wr = ap_access & pwrite & ap_live_q;
  assign ap_wr_err = ap_wr_err_q;
  assign ap_tab_re = ap_tab_re_s;
  assign ap_rd_addr = ap_addr_q;

endmodule
