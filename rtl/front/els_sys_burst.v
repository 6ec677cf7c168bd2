// Burst decode: legality, byte range and beat-walk constants of one AXI burst.
module els_sys_burst (
    addr,
    len,
    size,
    burst,
    bad,
    wrap,
    one_word,
    cmask_lo,
    range_addr,
    range_len,
    range_wrap_lg,
    range_end
);

  `include "els_defs.vh"

  localparam integer PAGE_OFF_W = 12;  // byte offset inside a 4 KB page

  input wire [AXI_ADDR_W-1:0] addr;
  input wire [AXI_LEN_W-1:0] len;
  input wire [AXI_SIZE_W-1:0] size;
  input wire [AXI_BURST_W-1:0] burst;
  output wire bad;  // no device access, SLVERR
  output wire wrap;
  output wire one_word;  // wrap container of 8 bytes or less
  output wire [2:0] cmask_lo;  // container mask inside a word, 7 unless small
  output wire [AXI_ADDR_W-1:0] range_addr;
  output wire [LEN_W-1:0] range_len;
  output wire [WRAP_LG_W-1:0] range_wrap_lg;
  output wire [PAGE_OFF_W-1:0] range_end;  // last byte of an INCR range

  // BEAT SIZE
  reg [2:0] size_mask;
  always @* begin
    case (size[1:0])
      2'd0: size_mask = 3'b000;
      2'd1: size_mask = 3'b001;
      2'd2: size_mask = 3'b011;
      default: size_mask = 3'b111;
    endcase
  end

  // INCR RANGE
  wire [LEN_W-1:0] span = {3'b000, len} << size[1:0];
  wire [LEN_W-1:0] incr_len = span | {8'd0, size_mask & ~addr[2:0]};
  wire [PAGE_OFF_W:0] incr_end = {1'b0, addr[PAGE_OFF_W-1:0]} + {2'b00, incr_len};

  // WRAP CONTAINER
  reg [2:0] len_lg;
  reg len_ok;
  always @* begin
    len_ok = 1'b1;
    case (len)
      8'd1:  len_lg = 3'd1;
      8'd3:  len_lg = 3'd2;
      8'd7:  len_lg = 3'd3;
      8'd15: len_lg = 3'd4;
      default: begin
        len_lg = 3'd0;
        len_ok = 1'b0;
      end
    endcase
  end

  wire [LEN_W-1:0] wrap_mask = span | {8'd0, size_mask};
  wire [2:0] wrap_lg = {1'b0, size[1:0]} + len_lg;
  wire wrap_small = (wrap_mask[LEN_W-1:3] == 8'd0);
  wire unaligned = |(addr[2:0] & size_mask);

  // LEGALITY
  wire is_incr = (burst == BURST_INCR);
  assign wrap = (burst == BURST_WRAP);
  assign bad = !(is_incr || wrap) || size[2] || (wrap && (!len_ok || unaligned)) ||
      (is_incr && incr_end[PAGE_OFF_W]);

  // BYTE RANGE
  assign one_word = wrap && wrap_small;
  assign cmask_lo = one_word ? wrap_mask[2:0] : 3'b111;
  assign range_addr = one_word ? {addr[AXI_ADDR_W-1:3], addr[2:0] & ~wrap_mask[2:0]} : addr;
  assign range_len = wrap ? wrap_mask : incr_len;
  assign range_wrap_lg = (wrap && !wrap_small) ? wrap_lg : {WRAP_LG_W{1'b0}};
  assign range_end = incr_end[PAGE_OFF_W-1:0];

endmodule
