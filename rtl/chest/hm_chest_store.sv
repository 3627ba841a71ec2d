// Estimate and CES2 arrays of one bank

module hm_chest_store
  import hm_pkg::*;
  import hm_chest_pkg::*;
#(
    parameter  hm_build_t   Build       = HmBuildLarge,
    localparam int unsigned NumAntennas = Build.num_antennas,
    localparam int unsigned AddrWidth   = Build.fft_max_log2,
    localparam int unsigned AntIdxWidth = hm_clog2(NumAntennas)
) (
    input  logic                       clk_i,
    input  logic                       store_valid_i,
    input  logic                       store_second_i,
    input  logic                       store_occupied_i,
    input  logic     [AntIdxWidth-1:0] store_antenna_i,
    input  logic     [  AddrWidth-1:0] store_bin_i,
    input  hm_chan_t                   store_value_i,
    input  logic                       smooth_i,
    input  logic                       pass_rd_en_i,
    input  logic     [  AddrWidth-1:0] pass_rd_addr_i,
    input  logic                       pass_wr_en_i,
    input  logic     [  AddrWidth-1:0] pass_wr_addr_i,
    input  hm_chan_t [NumAntennas-1:0] pass_wr_data_i,
    input  logic                       ready_i,
    input  logic                       rd_valid_i,
    input  logic     [  AddrWidth-1:0] rd_bin_i,
    output hm_chan_t [NumAntennas-1:0] est_rdata_o,
    output hm_chan_t [NumAntennas-1:0] second_rdata_o
);

  localparam int unsigned Depth = 2 ** AddrWidth;
  localparam int unsigned WordWidth = $bits(hm_chan_t);

  for (genvar a = 0; a < NumAntennas; a++) begin : g_ant
    logic stored_here;
    logic est_wen;
    logic [AddrWidth-1:0] est_waddr;
    hm_chan_t est_wdata;
    logic est_ren;
    logic [AddrWidth-1:0] est_raddr;
    logic second_en;
    logic second_we;
    logic [AddrWidth-1:0] second_addr;

    assign stored_here = store_valid_i && store_antenna_i == AntIdxWidth'(a);

    // Estimate array, CES1 first
    always_comb begin
      est_wen   = 1'b0;
      est_waddr = store_bin_i;
      est_wdata = store_value_i;
      est_ren   = 1'b0;
      est_raddr = store_bin_i;
      if (stored_here && !store_second_i) begin
        est_wen = store_occupied_i;
      end else if (smooth_i) begin
        est_wen   = pass_wr_en_i;
        est_waddr = pass_wr_addr_i;
        est_wdata = pass_wr_data_i[a];
      end
      if (ready_i) begin
        est_ren   = rd_valid_i;
        est_raddr = rd_bin_i;
      end else if (smooth_i) begin
        est_ren   = pass_rd_en_i;
        est_raddr = pass_rd_addr_i;
      end else if (stored_here && store_second_i) begin
        est_ren = 1'b1;
      end
    end

    hm_ram_1r1w #(
        .Depth(Depth),
        .Width(WordWidth)
    ) u_est (
        .clk_i  (clk_i),
        .wen_i  (est_wen),
        .waddr_i(est_waddr),
        .wdata_i(est_wdata),
        .ren_i  (est_ren),
        .raddr_i(est_raddr),
        .rdata_o(est_rdata_o[a])
    );

    // CES2 array
    always_comb begin
      second_en   = 1'b0;
      second_we   = 1'b0;
      second_addr = store_bin_i;
      if (stored_here && store_second_i) begin
        second_en = store_occupied_i;
        second_we = 1'b1;
      end else if (smooth_i) begin
        second_en   = pass_rd_en_i;
        second_addr = pass_rd_addr_i;
      end
    end

    hm_ram_sp #(
        .Depth(Depth),
        .Width(WordWidth)
    ) u_second (
        .clk_i  (clk_i),
        .en_i   (second_en),
        .we_i   (second_we),
        .addr_i (second_addr),
        .wdata_i(store_value_i),
        .rdata_o(second_rdata_o[a])
    );
  end

`ifndef SYNTHESIS
  // Skip the evaluation at time zero, which sees the random power-up state before the
  // testbench drives the reset
  // Reads of the equalizer and of the pass never meet
  a_one_reader :
  assert property (@(posedge clk_i) disable iff ($time == 0) !(ready_i === 1'b1 && smooth_i === 1'b1));
  // A beat is stored only outside the pass
  a_store_outside_pass :
  assert property (@(posedge clk_i) disable iff ($time == 0)
      !(store_valid_i === 1'b1 && smooth_i === 1'b1));
`endif

endmodule
