// Single-port RAM wrapper, synthesis view

module hm_ram_sp #(
    parameter  int unsigned Depth     = 256,
    parameter  int unsigned Width     = 32,
    localparam int unsigned AddrWidth = hm_pkg::hm_clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 en_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  import hm_ram_macro_pkg::*;

  localparam hm_tiling_t Tiling = hm_tile(1'b0, Depth, Width);
  localparam int unsigned MacroDepth = Tiling.macro_depth;
  localparam int unsigned MacroWidth = Tiling.macro_width;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned NumBanks = Tiling.banks;
  localparam int unsigned BankWidth = hm_pkg::hm_clog2(NumBanks);
  localparam int unsigned TiledWidth = Tiling.slices * MacroWidth;

  if (Depth * Width <= FlopBitsMax) begin : g_flops

    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    // Write or read one word
    always_ff @(posedge clk_i) begin
      if (en_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
      if (en_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

    logic [MacroAddrWidth-1:0] macro_addr;
    logic [     BankWidth-1:0] bank;
    logic [    TiledWidth-1:0] tiled_wdata;
    logic [    TiledWidth-1:0] bank_rdata  [NumBanks];

    // Split the address into bank and word
    assign macro_addr  = MacroAddrWidth'(addr_i);
    assign tiled_wdata = TiledWidth'(wdata_i);

    if (NumBanks > 1) begin : g_bank_index
      assign bank = BankWidth'(addr_i[AddrWidth-1:MacroAddrWidth]);
    end else begin : g_one_bank
      assign bank = '0;
    end

    // Tile the macros
    for (genvar bank_index = 0; bank_index < NumBanks; bank_index++) begin : g_bank
      for (genvar slice = 0; slice < Tiling.slices; slice++) begin : g_slice
        hm_ram_sp_macro #(
            .MacroDepth(MacroDepth),
            .MacroWidth(MacroWidth)
        ) u_macro (
            .clk_i  (clk_i),
            .men_i  (en_i && (bank == BankWidth'(bank_index))),
            .wen_i  (we_i),
            .ren_i  (!we_i),
            .addr_i (macro_addr),
            .wdata_i(tiled_wdata[slice*MacroWidth+:MacroWidth]),
            .rdata_o(bank_rdata[bank_index][slice*MacroWidth+:MacroWidth])
        );
      end
    end

    // Select the bank of the last read. The register only moves on a read,
    // so the word stays on rdata_o until the next read, as the macros do.
    if (NumBanks > 1) begin : g_read_mux
      logic [BankWidth-1:0] read_bank_q;

      always_ff @(posedge clk_i) begin
        if (en_i && !we_i) begin
          read_bank_q <= bank;
        end
      end

      assign rdata_o = bank_rdata[read_bank_q][Width-1:0];
    end else begin : g_no_mux
      assign rdata_o = bank_rdata[0][Width-1:0];
    end

  end

`ifndef SYNTHESIS
  // Check the address range
  a_addr_range :
  assert property (@(posedge clk_i) en_i === 1'b1 |-> 32'(addr_i) < Depth);
`endif

endmodule
