// One CS region lookup: hit, usable and the lowest matching CS of an address.
module els_addr_dec_lookup (
    region_addr,
    rg_cs_base,
    rg_cs_size_lg,
    rg_cs_en,
    rg_cs_valid,
    lk_hit,
    lk_ok,
    lk_cs
);

  `include "els_defs.vh"

  input wire [BASE_W-1:0] region_addr;  // address bits [31:12]
  input wire [NUM_CS*BASE_W-1:0] rg_cs_base;
  input wire [NUM_CS*SIZE_LG_W-1:0] rg_cs_size_lg;
  input wire [NUM_CS-1:0] rg_cs_en;
  input wire [NUM_CS-1:0] rg_cs_valid;
  output wire lk_hit;
  output wire lk_ok;
  output wire [CS_IDX_W-1:0] lk_cs;

  localparam [BASE_W-1:0] ALL_ONES = {BASE_W{1'b1}};
  localparam [BASE_W-1:0] ALL_ZEROS = {BASE_W{1'b0}};

  // REGION COMPARE PER CS
  wire [NUM_CS-1:0] lk_region_hit;
  genvar cs;
  generate
    for (cs = 0; cs < NUM_CS; cs = cs + 1) begin : g_region
      wire [BASE_W-1:0] region_mask = ALL_ONES << rg_cs_size_lg[cs*SIZE_LG_W+:SIZE_LG_W];
      wire [BASE_W-1:0] region_diff = region_addr ^ rg_cs_base[cs*BASE_W+:BASE_W];
      assign lk_region_hit[cs] = ((region_diff & region_mask) == ALL_ZEROS);
    end
  endgenerate

  // LOWEST CS WINS
  reg [CS_IDX_W-1:0] lk_cs_sel;
  integer idx;
  always @(*) begin
    lk_cs_sel = {CS_IDX_W{1'b0}};
    for (idx = NUM_CS - 1; idx >= 0; idx = idx - 1) begin
      if (lk_region_hit[idx]) begin
        lk_cs_sel = idx[CS_IDX_W-1:0];
      end
    end
  end

  assign lk_hit = |lk_region_hit;
  assign lk_cs  = lk_cs_sel;
  assign lk_ok  = lk_hit & rg_cs_en[lk_cs_sel] & rg_cs_valid[lk_cs_sel];

endmodule
