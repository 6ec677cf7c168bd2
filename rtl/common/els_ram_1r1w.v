// One-read one-write RAM wrapper with registered read data.
module els_ram_1r1w #(
    parameter DEPTH  = 128,
    parameter ADDR_W = 7,
    parameter DATA_W = 64
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [DATA_W-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [DATA_W-1:0] rd_data
);

  // 128 x 64 arrays map to the ASAP7 register-file macro when ELS_RAM_MACRO is
  // defined, as synthesis does by default. RTL simulation keeps the flops unless
  // it defines the same and loads the macro model.
`ifdef ELS_RAM_MACRO
  localparam USE_MACRO = (DEPTH == 128) && (ADDR_W == 7) && (DATA_W == 64);
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
`ifdef ELS_RAM_MACRO
      wire [DATA_W-1:0] ram_rdata;
      reg [DATA_W-1:0] ram_hold_q;
      reg ram_rd_q;

      // The macro gives no promise on its output after a cycle without a
      // read, so the last read word is held here and selected until the next
      // read. Neither register needs a reset: ram_rd_q only steers a mux
      // between two words that are both undefined before the first read.
      always @(posedge clk) begin
        ram_rd_q <= rd_en;
        if (ram_rd_q) begin
          ram_hold_q <= ram_rdata;
        end
      end

      assign rd_data = ram_rd_q ? ram_rdata : ram_hold_q;

      fakeregfile_128x64 u_macro (
          .wclk     (clk),
          .wen_in   (wr_en),
          .waddr_in (wr_addr),
          .wdata_in (wr_data),
          .wmask_in ({DATA_W{1'b1}}),
          .rclk     (clk),
          .ren_in   (rd_en),
          .raddr_in (rd_addr),
          .rdata_out(ram_rdata)
      );
`endif
    end else begin : g_flops
      // Storage has no reset, as in the register-file macro it stands for
      reg [DATA_W-1:0] mem[0:DEPTH-1];
      reg [DATA_W-1:0] rd_data_q;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_q <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_q;
    end
  endgenerate

endmodule
