// Saturating fit of a signed value into a narrower two's complement width.
// Included inside module bodies, after els_defs.vh.

localparam integer SAT_W = 40;  // widest value any caller passes

// Every module that includes this file has its own copy. Verilator reports the
// copy in a child instance as hiding the parent's, so that warning is waived.
/* verilator lint_off VARHIDDEN */

// Hold a signed value to the range of a signed width, 2 to SAT_W bits. The
// caller sign-extends its value to SAT_W bits and keeps the low width bits.
function [SAT_W-1:0] sat_fit;
  input [SAT_W-1:0] value;
  input integer width;
  reg signed [SAT_W-1:0] high;
  reg signed [SAT_W-1:0] low;
  begin
    high = ({{(SAT_W - 1) {1'b0}}, 1'b1} <<< (width - 1)) - 1;
    low = -high - 1;
    if ($signed(value) > high) begin
      sat_fit = high;
    end else if ($signed(value) < low) begin
      sat_fit = low;
    end else begin
      sat_fit = value;
    end
  end
endfunction
/* verilator lint_on VARHIDDEN */
