// Two-port RAM wrapper, synthesis view

module hm_ram_1r1w #(
    parameter  int unsigned Depth     = 256,
    parameter  int unsigned Width     = 32,
    localparam int unsigned AddrWidth = hm_pkg::hm_clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 wen_i,
    input  logic [AddrWidth-1:0] waddr_i,
    input  logic [    Width-1:0] wdata_i,
    input  logic                 ren_i,
    input  logic [AddrWidth-1:0] raddr_i,
    output logic [    Width-1:0] rdata_o
);

  import hm_ram_macro_pkg::*;

  localparam hm_tiling_t Tiling = hm_tile(1'b1, Depth, Width);
  localparam int unsigned MacroDepth = Tiling.macro_depth;
  localparam int unsigned MacroWidth = Tiling.macro_width;
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned NumBanks = Tiling.banks;
  localparam int unsigned BankWidth = hm_pkg::hm_clog2(NumBanks);
  localparam int unsigned TiledWidth = Tiling.slices * MacroWidth;

  if (Depth * Width <= FlopBitsMax) begin : g_flops

    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    // Write a word
    always_ff @(posedge clk_i) begin
      if (wen_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    // Read a word, old data on a collision
    always_ff @(posedge clk_i) begin
      if (ren_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macros

    logic                  pending_q;
    logic [ AddrWidth-1:0] pending_addr_q;
    logic [     Width-1:0] pending_data_q;
    logic                  bypass_q;
    logic [     Width-1:0] bypass_data_q;
    logic [ BankWidth-1:0] write_bank;
    logic [ BankWidth-1:0] read_bank;
    logic [TiledWidth-1:0] tiled_wdata;
    logic [TiledWidth-1:0] bank_rdata     [NumBanks];
    logic [     Width-1:0] macro_rdata;

    // Hold each write for one cycle before it reaches the macros. The IHP
    // two-port macros leave a read of the address being written undefined,
    // so a read in the cycle of the write still finds the old word in the
    // array, and a read in the next cycle takes the word from the bypass.
    always_ff @(posedge clk_i) begin
      pending_q <= wen_i;
      if (wen_i) begin
        pending_addr_q <= waddr_i;
        pending_data_q <= wdata_i;
      end
    end

    // Catch a read of the word being written
    always_ff @(posedge clk_i) begin
      if (ren_i) begin
        bypass_q <= pending_q && (raddr_i == pending_addr_q);
        bypass_data_q <= pending_data_q;
      end
    end

    // Split the addresses into bank and word
    assign tiled_wdata = TiledWidth'(pending_data_q);

    if (NumBanks > 1) begin : g_bank_index
      assign write_bank = BankWidth'(pending_addr_q[AddrWidth-1:MacroAddrWidth]);
      assign read_bank  = BankWidth'(raddr_i[AddrWidth-1:MacroAddrWidth]);
    end else begin : g_one_bank
      assign write_bank = '0;
      assign read_bank  = '0;
    end

    // Tile the macros
    for (genvar bank_index = 0; bank_index < NumBanks; bank_index++) begin : g_bank
      for (genvar slice = 0; slice < Tiling.slices; slice++) begin : g_slice
        hm_ram_tp_macro #(
            .MacroDepth(MacroDepth),
            .MacroWidth(MacroWidth)
        ) u_macro (
            .clk_i  (clk_i),
            .wen_i  (pending_q && (write_bank == BankWidth'(bank_index))),
            .waddr_i(MacroAddrWidth'(pending_addr_q)),
            .wdata_i(tiled_wdata[slice*MacroWidth+:MacroWidth]),
            .ren_i  (ren_i && (read_bank == BankWidth'(bank_index))),
            .raddr_i(MacroAddrWidth'(raddr_i)),
            .rdata_o(bank_rdata[bank_index][slice*MacroWidth+:MacroWidth])
        );
      end
    end

    // Select the bank of the last read
    if (NumBanks > 1) begin : g_read_mux
      logic [BankWidth-1:0] read_bank_q;

      always_ff @(posedge clk_i) begin
        if (ren_i) begin
          read_bank_q <= read_bank;
        end
      end

      assign macro_rdata = bank_rdata[read_bank_q][Width-1:0];
    end else begin : g_no_mux
      assign macro_rdata = bank_rdata[0][Width-1:0];
    end

    assign rdata_o = bypass_q ? bypass_data_q : macro_rdata;

`ifndef SYNTHESIS
    // Check that a write is held for exactly one cycle
    a_pending_follows_write :
    assert property (@(posedge clk_i) wen_i === 1'b1 |=> pending_q && pending_addr_q == $past(
        waddr_i
    ));
`endif

  end

`ifndef SYNTHESIS
  // Check the address ranges
  a_waddr_range :
  assert property (@(posedge clk_i) wen_i === 1'b1 |-> 32'(waddr_i) < Depth);
  a_raddr_range :
  assert property (@(posedge clk_i) ren_i === 1'b1 |-> 32'(raddr_i) < Depth);
`endif

endmodule
