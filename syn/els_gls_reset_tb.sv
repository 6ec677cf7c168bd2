// Gate-level reset check: the netlist starts from unknown values and must leave reset with every control output known.
module els_gls_reset_tb;

  localparam real CLK_HALF_NS = 1.5;
  localparam integer RESET_CYCLES = 8;
  localparam integer RUN_CYCLES = 200;

  reg clk;
  reg rst_n = 1'b0;

  // INPUTS
  // Every input is held at an idle value, so only the start state is unknown
  reg [3:0] xip_arid = 4'd0;
  reg [31:0] xip_araddr = 32'd0;
  reg [7:0] xip_arlen = 8'd0;
  reg [2:0] xip_arsize = 3'd0;
  reg [1:0] xip_arburst = 2'd0;
  reg xip_arlock = 1'b0;
  reg [3:0] xip_arcache = 4'd0;
  reg [2:0] xip_arprot = 3'd0;
  reg xip_arvalid = 1'b0;
  reg xip_rready = 1'b1;
  reg [2:0] sys_awid = 3'd0;
  reg [31:0] sys_awaddr = 32'd0;
  reg [7:0] sys_awlen = 8'd0;
  reg [2:0] sys_awsize = 3'd0;
  reg [1:0] sys_awburst = 2'd0;
  reg sys_awlock = 1'b0;
  reg [3:0] sys_awcache = 4'd0;
  reg [2:0] sys_awprot = 3'd0;
  reg sys_awvalid = 1'b0;
  reg [63:0] sys_wdata = 64'd0;
  reg [7:0] sys_wstrb = 8'd0;
  reg sys_wlast = 1'b0;
  reg sys_wvalid = 1'b0;
  reg sys_bready = 1'b1;
  reg [2:0] sys_arid = 3'd0;
  reg [31:0] sys_araddr = 32'd0;
  reg [7:0] sys_arlen = 8'd0;
  reg [2:0] sys_arsize = 3'd0;
  reg [1:0] sys_arburst = 2'd0;
  reg sys_arlock = 1'b0;
  reg [3:0] sys_arcache = 4'd0;
  reg [2:0] sys_arprot = 3'd0;
  reg sys_arvalid = 1'b0;
  reg sys_rready = 1'b1;
  reg [13:0] apb_paddr = 14'd0;
  reg apb_psel = 1'b0;
  reg apb_penable = 1'b0;
  reg apb_pwrite = 1'b0;
  reg [31:0] apb_pwdata = 32'd0;
  reg [3:0] apb_pstrb = 4'd0;
  reg [2:0] apb_pprot = 3'd0;
  reg pwr_req = 1'b0;
  reg [9:0] temp_code = 10'd512;
  reg temp_valid = 1'b1;
  reg dft_cg_enable = 1'b0;
  reg phy0_rx_valid = 1'b0;
  reg [1:0] phy0_rwds_in = 2'd0;
  reg [15:0] phy0_dq_in = 16'd0;
  reg phy1_rx_valid = 1'b0;
  reg [1:0] phy1_rwds_in = 2'd0;
  reg [15:0] phy1_dq_in = 16'd0;

  // OUTPUTS
  wire xip_arready;
  wire [3:0] xip_rid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Payload, not checked
  wire [63:0] xip_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] xip_rresp;
  wire xip_rlast;
  wire xip_rvalid;
  wire sys_awready;
  wire sys_wready;
  wire [2:0] sys_bid;
  wire [1:0] sys_bresp;
  wire sys_bvalid;
  wire sys_arready;
  wire [2:0] sys_rid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Payload, not checked
  wire [63:0] sys_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] sys_rresp;
  wire sys_rlast;
  wire sys_rvalid;
  /* verilator lint_off UNUSEDSIGNAL */
  // Payload, not checked
  wire [31:0] apb_prdata;
  /* verilator lint_on UNUSEDSIGNAL */
  wire apb_pready;
  wire apb_pslverr;
  wire irq;
  wire pwr_ack;
  wire phy0_ck_en;
  wire phy0_ck_div;
  wire [1:0] phy0_cs_n;
  /* verilator lint_off UNUSEDSIGNAL */
  // Payload, not checked
  wire [15:0] phy0_dq_out;
  /* verilator lint_on UNUSEDSIGNAL */
  wire phy0_dq_oe;
  wire [1:0] phy0_rwds_out;
  wire phy0_rwds_oe;
  wire [7:0] phy0_strobe_code;
  wire [39:0] phy0_deskew_code;
  wire phy1_ck_en;
  wire phy1_ck_div;
  wire [1:0] phy1_cs_n;
  /* verilator lint_off UNUSEDSIGNAL */
  // Payload, not checked
  wire [15:0] phy1_dq_out;
  /* verilator lint_on UNUSEDSIGNAL */
  wire phy1_dq_oe;
  wire [1:0] phy1_rwds_out;
  wire phy1_rwds_oe;
  wire [7:0] phy1_strobe_code;
  wire [39:0] phy1_deskew_code;

  els_psramc dut (
      .clk(clk),
      .rst_n(rst_n),
      .xip_arid(xip_arid),
      .xip_araddr(xip_araddr),
      .xip_arlen(xip_arlen),
      .xip_arsize(xip_arsize),
      .xip_arburst(xip_arburst),
      .xip_arlock(xip_arlock),
      .xip_arcache(xip_arcache),
      .xip_arprot(xip_arprot),
      .xip_arvalid(xip_arvalid),
      .xip_arready(xip_arready),
      .xip_rid(xip_rid),
      .xip_rdata(xip_rdata),
      .xip_rresp(xip_rresp),
      .xip_rlast(xip_rlast),
      .xip_rvalid(xip_rvalid),
      .xip_rready(xip_rready),
      .sys_awid(sys_awid),
      .sys_awaddr(sys_awaddr),
      .sys_awlen(sys_awlen),
      .sys_awsize(sys_awsize),
      .sys_awburst(sys_awburst),
      .sys_awlock(sys_awlock),
      .sys_awcache(sys_awcache),
      .sys_awprot(sys_awprot),
      .sys_awvalid(sys_awvalid),
      .sys_awready(sys_awready),
      .sys_wdata(sys_wdata),
      .sys_wstrb(sys_wstrb),
      .sys_wlast(sys_wlast),
      .sys_wvalid(sys_wvalid),
      .sys_wready(sys_wready),
      .sys_bid(sys_bid),
      .sys_bresp(sys_bresp),
      .sys_bvalid(sys_bvalid),
      .sys_bready(sys_bready),
      .sys_arid(sys_arid),
      .sys_araddr(sys_araddr),
      .sys_arlen(sys_arlen),
      .sys_arsize(sys_arsize),
      .sys_arburst(sys_arburst),
      .sys_arlock(sys_arlock),
      .sys_arcache(sys_arcache),
      .sys_arprot(sys_arprot),
      .sys_arvalid(sys_arvalid),
      .sys_arready(sys_arready),
      .sys_rid(sys_rid),
      .sys_rdata(sys_rdata),
      .sys_rresp(sys_rresp),
      .sys_rlast(sys_rlast),
      .sys_rvalid(sys_rvalid),
      .sys_rready(sys_rready),
      .apb_paddr(apb_paddr),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_pprot(apb_pprot),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq(irq),
      .pwr_req(pwr_req),
      .pwr_ack(pwr_ack),
      .temp_code(temp_code),
      .temp_valid(temp_valid),
      .dft_cg_enable(dft_cg_enable),
      .phy0_ck_en(phy0_ck_en),
      .phy0_ck_div(phy0_ck_div),
      .phy0_cs_n(phy0_cs_n),
      .phy0_dq_out(phy0_dq_out),
      .phy0_dq_oe(phy0_dq_oe),
      .phy0_rwds_out(phy0_rwds_out),
      .phy0_rwds_oe(phy0_rwds_oe),
      .phy0_rx_valid(phy0_rx_valid),
      .phy0_rwds_in(phy0_rwds_in),
      .phy0_dq_in(phy0_dq_in),
      .phy0_strobe_code(phy0_strobe_code),
      .phy0_deskew_code(phy0_deskew_code),
      .phy1_ck_en(phy1_ck_en),
      .phy1_ck_div(phy1_ck_div),
      .phy1_cs_n(phy1_cs_n),
      .phy1_dq_out(phy1_dq_out),
      .phy1_dq_oe(phy1_dq_oe),
      .phy1_rwds_out(phy1_rwds_out),
      .phy1_rwds_oe(phy1_rwds_oe),
      .phy1_rx_valid(phy1_rx_valid),
      .phy1_rwds_in(phy1_rwds_in),
      .phy1_dq_in(phy1_dq_in),
      .phy1_strobe_code(phy1_strobe_code),
      .phy1_deskew_code(phy1_deskew_code)
  );

  // Ports that must be low while rst_n is low
  wire [9:0] closed = {
    xip_arready,
    sys_awready,
    sys_wready,
    sys_arready,
    apb_pready,
    xip_rvalid,
    sys_rvalid,
    sys_bvalid,
    irq,
    pwr_ack
  };

  initial clk = 1'b0;
  always #(CLK_HALF_NS) clk = !clk;

  integer cycle;
  integer failures = 0;

  task automatic expect_known(input string name, input [63:0] value);
    if ($isunknown(value)) begin
      failures = failures + 1;
      if (failures <= 20) begin
        $display("cycle %0d after reset: %s is unknown (%b)", cycle, name, value);
      end
    end
  endtask

  // CONTROL OUTPUTS
  // Read data and PHY write data are payload and may stay unknown until written. AXI ID,
  // response and last are payload too, so they are checked only while their valid is high.
  // Each group is widened to the 64 bits of expect_known, and zero bits are known
  /* verilator lint_off WIDTHEXPAND */
  task automatic check_controls;
    begin
      expect_known("xip_arready", xip_arready);
      expect_known("xip_rvalid", xip_rvalid);
      if (xip_rvalid === 1'b1) begin
        expect_known("xip_r", {xip_rlast, xip_rid, xip_rresp});
      end
      expect_known("sys_ready", {sys_awready, sys_wready, sys_arready});
      expect_known("sys_bvalid", sys_bvalid);
      if (sys_bvalid === 1'b1) begin
        expect_known("sys_b", {sys_bid, sys_bresp});
      end
      expect_known("sys_rvalid", sys_rvalid);
      if (sys_rvalid === 1'b1) begin
        expect_known("sys_r", {sys_rlast, sys_rid, sys_rresp});
      end
      expect_known("apb_pready", apb_pready);
      if (apb_pready === 1'b1) begin
        expect_known("apb_pslverr", apb_pslverr);
      end
      expect_known("irq", irq);
      expect_known("pwr_ack", pwr_ack);
      expect_known("phy0_ck_cs", {phy0_ck_en, phy0_ck_div, phy0_cs_n});
      expect_known("phy0_oe", {phy0_dq_oe, phy0_rwds_oe});
      expect_known("phy0_rwds_out", phy0_rwds_out);
      expect_known("phy0_strobe_code", phy0_strobe_code);
      expect_known("phy0_deskew_code", phy0_deskew_code);
      expect_known("phy1_ck_cs", {phy1_ck_en, phy1_ck_div, phy1_cs_n});
      expect_known("phy1_oe", {phy1_dq_oe, phy1_rwds_oe});
      expect_known("phy1_rwds_out", phy1_rwds_out);
      expect_known("phy1_strobe_code", phy1_strobe_code);
      expect_known("phy1_deskew_code", phy1_deskew_code);
    end
  endtask
  /* verilator lint_on WIDTHEXPAND */

  // SEQUENCE
  // Reset is low from time zero. Outputs are sampled half a nanosecond before each rising edge.
  initial begin
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      #(2 * CLK_HALF_NS - 0.5);
      if (closed !== 10'd0) begin
        $display("cycle %0d in reset: ports not closed (%b)", cycle, closed);
        failures = failures + 1;
      end
    end
    @(posedge clk);
    #0.2 rst_n = 1'b1;
    for (cycle = 0; cycle < RUN_CYCLES; cycle = cycle + 1) begin
      #(2 * CLK_HALF_NS - 0.7);
      check_controls();
      @(posedge clk);
      #0.2;
    end
    if (failures != 0) begin
      $error("reset from unknown state: %0d failing samples", failures);
    end else begin
      $display("reset from unknown state: every control output known for %0d cycles", RUN_CYCLES);
    end
    $finish;
  end

endmodule
