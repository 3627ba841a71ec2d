// Reciprocal seed lookup

module hm_recip_seed #(
    parameter  int unsigned Width    = 16,
    localparam int unsigned EstWidth = Width + 6
) (
    input  logic                clk_i,
    input  logic [   Width-1:0] d_i,
    output logic [   Width-1:0] d_o,
    output logic [EstWidth-1:0] seed_o
);

  localparam int unsigned SeedBits = 6;
  localparam int unsigned SeedFraction = 10;
  localparam int unsigned SeedWidth = SeedFraction + 1;
  localparam int unsigned GuardBits = 4;
  localparam int unsigned Fraction = Width + GuardBits;

  // Seed 1/d for each interval of d, round(2^18 / (129 + 2k))
  localparam logic [SeedWidth-1:0] SeedTable[2**SeedBits] = '{
      11'd2032,
      11'd2001,
      11'd1971,
      11'd1942,
      11'd1913,
      11'd1886,
      11'd1859,
      11'd1833,
      11'd1808,
      11'd1783,
      11'd1759,
      11'd1736,
      11'd1713,
      11'd1691,
      11'd1670,
      11'd1649,
      11'd1628,
      11'd1608,
      11'd1589,
      11'd1570,
      11'd1551,
      11'd1533,
      11'd1515,
      11'd1498,
      11'd1481,
      11'd1464,
      11'd1448,
      11'd1432,
      11'd1417,
      11'd1402,
      11'd1387,
      11'd1372,
      11'd1358,
      11'd1344,
      11'd1331,
      11'd1317,
      11'd1304,
      11'd1291,
      11'd1279,
      11'd1266,
      11'd1254,
      11'd1242,
      11'd1231,
      11'd1219,
      11'd1208,
      11'd1197,
      11'd1186,
      11'd1176,
      11'd1165,
      11'd1155,
      11'd1145,
      11'd1135,
      11'd1125,
      11'd1116,
      11'd1106,
      11'd1097,
      11'd1088,
      11'd1079,
      11'd1070,
      11'd1061,
      11'd1053,
      11'd1044,
      11'd1036,
      11'd1028
  };

  logic [   Width-1:0] d_q;
  logic [EstWidth-1:0] seed_q;

  // Look up the seed from the bits below the leading one
  always_ff @(posedge clk_i) begin
    d_q    <= d_i;
    seed_q <= EstWidth'(SeedTable[d_i[Width-2-:SeedBits]]) << (Fraction - SeedFraction);
  end

  assign d_o = d_q;
  assign seed_o = seed_q;

`ifndef SYNTHESIS
  initial begin
    assert (Width >= 8 && Width <= 24)
    else $fatal(1, "hm_recip_seed: Width must be 8 to 24");
  end
`endif

endmodule
