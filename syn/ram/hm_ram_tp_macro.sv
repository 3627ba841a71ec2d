// IHP SG13G2 two-port SRAM macro

// Port A only writes and port B only reads.
// verilog_format: off
`define HM_SRAM_2P_PORTS \
      .A_CLK (clk_i), \
      .A_MEN (wen_i), \
      .A_WEN (1'b1), \
      .A_REN (1'b0), \
      .A_ADDR(waddr_i), \
      .A_DIN (wdata_i), \
      .A_DLY (1'b1), \
      .A_DOUT(write_port_rdata), \
      .B_CLK (clk_i), \
      .B_MEN (ren_i), \
      .B_WEN (1'b0), \
      .B_REN (1'b1), \
      .B_ADDR(raddr_i), \
      .B_DIN ({MacroWidth{1'b0}}), \
      .B_DLY (1'b1), \
      .B_DOUT(rdata_o)

`define HM_SRAM_2P(cell) \
  cell u_sram ( \
      `HM_SRAM_2P_PORTS \
  );

`define HM_SRAM_2P_BIST(cell) \
  cell u_sram ( \
      `HM_SRAM_2P_PORTS, \
      .A_BM       ({MacroWidth{1'b1}}), \
      .A_BIST_CLK (1'b0), \
      .A_BIST_EN  (1'b0), \
      .A_BIST_MEN (1'b0), \
      .A_BIST_WEN (1'b0), \
      .A_BIST_REN (1'b0), \
      .A_BIST_ADDR({MacroAddrWidth{1'b0}}), \
      .A_BIST_DIN ({MacroWidth{1'b0}}), \
      .A_BIST_BM  ({MacroWidth{1'b0}}), \
      .B_BM       ({MacroWidth{1'b1}}), \
      .B_BIST_CLK (1'b0), \
      .B_BIST_EN  (1'b0), \
      .B_BIST_MEN (1'b0), \
      .B_BIST_WEN (1'b0), \
      .B_BIST_REN (1'b0), \
      .B_BIST_ADDR({MacroAddrWidth{1'b0}}), \
      .B_BIST_DIN ({MacroWidth{1'b0}}), \
      .B_BIST_BM  ({MacroWidth{1'b0}}) \
  );
// verilog_format: on

module hm_ram_tp_macro #(
    parameter  int unsigned MacroDepth     = 1024,
    parameter  int unsigned MacroWidth     = 32,
    localparam int unsigned MacroAddrWidth = $clog2(MacroDepth)
) (
    input  logic                      clk_i,
    input  logic                      wen_i,
    input  logic [MacroAddrWidth-1:0] waddr_i,
    input  logic [    MacroWidth-1:0] wdata_i,
    input  logic                      ren_i,
    input  logic [MacroAddrWidth-1:0] raddr_i,
    output logic [    MacroWidth-1:0] rdata_o
);

  // The write port never reads
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MacroWidth-1:0] write_port_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  // Select the cell by its shape. The 64-word cells have no mask or test port.
  if (MacroDepth == 64 && MacroWidth == 22) begin : g_64x22
    `HM_SRAM_2P(RM_IHPSG13_2P_64x22_c2)
  end else if (MacroDepth == 64 && MacroWidth == 32) begin : g_64x32
    `HM_SRAM_2P(RM_IHPSG13_2P_64x32_c2)
  end else if (MacroDepth == 256 && MacroWidth == 8) begin : g_256x8
    `HM_SRAM_2P_BIST(RM_IHPSG13_2P_256x8_c2_bm_bist)
  end else if (MacroDepth == 256 && MacroWidth == 16) begin : g_256x16
    `HM_SRAM_2P_BIST(RM_IHPSG13_2P_256x16_c2_bm_bist)
  end else if (MacroDepth == 256 && MacroWidth == 32) begin : g_256x32
    `HM_SRAM_2P_BIST(RM_IHPSG13_2P_256x32_c2_bm_bist)
  end else if (MacroDepth == 512 && MacroWidth == 8) begin : g_512x8
    `HM_SRAM_2P_BIST(RM_IHPSG13_2P_512x8_c2_bm_bist)
  end else if (MacroDepth == 512 && MacroWidth == 16) begin : g_512x16
    `HM_SRAM_2P_BIST(RM_IHPSG13_2P_512x16_c2_bm_bist)
  end else if (MacroDepth == 512 && MacroWidth == 32) begin : g_512x32
    `HM_SRAM_2P_BIST(RM_IHPSG13_2P_512x32_c2_bm_bist)
  end else if (MacroDepth == 1024 && MacroWidth == 16) begin : g_1024x16
    `HM_SRAM_2P_BIST(RM_IHPSG13_2P_1024x16_c2_bm_bist)
  end else if (MacroDepth == 1024 && MacroWidth == 32) begin : g_1024x32
    `HM_SRAM_2P_BIST(RM_IHPSG13_2P_1024x32_c2_bm_bist)
  end else begin : g_unknown
    $error("hm_ram_tp_macro: no two-port macro of %0d x %0d", MacroDepth, MacroWidth);
  end

endmodule

`undef HM_SRAM_2P_BIST
`undef HM_SRAM_2P
`undef HM_SRAM_2P_PORTS
