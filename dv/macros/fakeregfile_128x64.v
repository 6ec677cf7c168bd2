// Simulation model of the ASAP7 platform's 128 x 64 register file, never synthesized.
module fakeregfile_128x64 (
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out
);

  localparam DEPTH = 128;
  localparam DATA_W = 64;

  reg [DATA_W-1:0] mem[0:DEPTH-1];
  integer index;

  // WRITE PORT
  // An unknown enable or address may have written any word, so every word it
  // could reach is made unknown.
  always @(posedge wclk) begin
    if (wen_in === 1'b1 && !$isunknown(waddr_in)) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end else if (wen_in !== 1'b0) begin
      for (index = 0; index < DEPTH; index = index + 1) begin
        mem[index] <= {DATA_W{1'bx}};
      end
    end
  end

  // READ PORT
  // The output is promised only in the cycle after a read. A read of the word
  // written at the same edge is unknown, as is the output after an idle cycle.
  wire write_hit;

  assign write_hit = (wen_in !== 1'b0) && (waddr_in === raddr_in || $isunknown(waddr_in));

  always @(posedge rclk) begin
    if (ren_in !== 1'b1 || $isunknown(raddr_in) || (wclk === 1'b1 && write_hit)) begin
      rdata_out <= {DATA_W{1'bx}};
    end else begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
