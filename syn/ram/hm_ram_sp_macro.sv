// IHP SG13G2 single-port SRAM macro

// verilog_format: off
`define HM_SRAM_1P(cell) \
  cell u_sram ( \
      .A_CLK      (clk_i), \
      .A_MEN      (men_i), \
      .A_WEN      (wen_i), \
      .A_REN      (ren_i), \
      .A_ADDR     (addr_i), \
      .A_DIN      (wdata_i), \
      .A_DLY      (1'b1), \
      .A_DOUT     (rdata_o), \
      .A_BM       ({MacroWidth{1'b1}}), \
      .A_BIST_CLK (1'b0), \
      .A_BIST_EN  (1'b0), \
      .A_BIST_MEN (1'b0), \
      .A_BIST_WEN (1'b0), \
      .A_BIST_REN (1'b0), \
      .A_BIST_ADDR({MacroAddrWidth{1'b0}}), \
      .A_BIST_DIN ({MacroWidth{1'b0}}), \
      .A_BIST_BM  ({MacroWidth{1'b0}}) \
  );
// verilog_format: on

module hm_ram_sp_macro #(
    parameter  int unsigned MacroDepth     = 1024,
    parameter  int unsigned MacroWidth     = 32,
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth)
) (
    input  logic                      clk_i,
    input  logic                      men_i,
    input  logic                      wen_i,
    input  logic                      ren_i,
    input  logic [MacroAddrWidth-1:0] addr_i,
    input  logic [    MacroWidth-1:0] wdata_i,
    output logic [    MacroWidth-1:0] rdata_o
);

  // Select the cell by its shape. A_DLY must be tied high on every IHP macro.
  if (MacroDepth == 64 && MacroWidth == 64) begin : g_64x64
    `HM_SRAM_1P(RM_IHPSG13_1P_64x64_c2_bm_bist)
  end else if (MacroDepth == 256 && MacroWidth == 8) begin : g_256x8
    `HM_SRAM_1P(RM_IHPSG13_1P_256x8_c3_bm_bist)
  end else if (MacroDepth == 256 && MacroWidth == 16) begin : g_256x16
    `HM_SRAM_1P(RM_IHPSG13_1P_256x16_c2_bm_bist)
  end else if (MacroDepth == 256 && MacroWidth == 32) begin : g_256x32
    `HM_SRAM_1P(RM_IHPSG13_1P_256x32_c2_bm_bist)
  end else if (MacroDepth == 256 && MacroWidth == 48) begin : g_256x48
    `HM_SRAM_1P(RM_IHPSG13_1P_256x48_c2_bm_bist)
  end else if (MacroDepth == 256 && MacroWidth == 64) begin : g_256x64
    `HM_SRAM_1P(RM_IHPSG13_1P_256x64_c2_bm_bist)
  end else if (MacroDepth == 512 && MacroWidth == 8) begin : g_512x8
    `HM_SRAM_1P(RM_IHPSG13_1P_512x8_c3_bm_bist)
  end else if (MacroDepth == 512 && MacroWidth == 16) begin : g_512x16
    `HM_SRAM_1P(RM_IHPSG13_1P_512x16_c2_bm_bist)
  end else if (MacroDepth == 512 && MacroWidth == 32) begin : g_512x32
    `HM_SRAM_1P(RM_IHPSG13_1P_512x32_c2_bm_bist)
  end else if (MacroDepth == 512 && MacroWidth == 64) begin : g_512x64
    `HM_SRAM_1P(RM_IHPSG13_1P_512x64_c2_bm_bist)
  end else if (MacroDepth == 1024 && MacroWidth == 8) begin : g_1024x8
    `HM_SRAM_1P(RM_IHPSG13_1P_1024x8_c2_bm_bist)
  end else if (MacroDepth == 1024 && MacroWidth == 16) begin : g_1024x16
    `HM_SRAM_1P(RM_IHPSG13_1P_1024x16_c2_bm_bist)
  end else if (MacroDepth == 1024 && MacroWidth == 32) begin : g_1024x32
    `HM_SRAM_1P(RM_IHPSG13_1P_1024x32_c2_bm_bist)
  end else if (MacroDepth == 1024 && MacroWidth == 64) begin : g_1024x64
    `HM_SRAM_1P(RM_IHPSG13_1P_1024x64_c2_bm_bist)
  end else begin : g_unknown
    $error("hm_ram_sp_macro: no single-port macro of %0d x %0d", MacroDepth, MacroWidth);
  end

endmodule

`undef HM_SRAM_1P
