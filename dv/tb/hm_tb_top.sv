// Top-level testbench wrapper

module hm_tb_top
  import hm_pkg::*;
#(
    parameter int Build = 0
) (
    input logic clk,
    input logic rst_n,
    input logic presetn,

    input  logic                    s_ant0_tvalid,
    output logic                    s_ant0_tready,
    input  logic [2*HmAdcWidth-1:0] s_ant0_tdata,
    input  logic                    s_ant1_tvalid,
    output logic                    s_ant1_tready,
    input  logic [2*HmAdcWidth-1:0] s_ant1_tdata,
    input  logic                    s_ant2_tvalid,
    output logic                    s_ant2_tready,
    input  logic [2*HmAdcWidth-1:0] s_ant2_tdata,
    input  logic                    s_ant3_tvalid,
    output logic                    s_ant3_tready,
    input  logic [2*HmAdcWidth-1:0] s_ant3_tdata,

    output logic [HmAgcWidth-1:0] agc_gain,

    output logic                      m_llr_tvalid,
    input  logic                      m_llr_tready,
    output logic [HmOutDataWidth-1:0] m_llr_tdata,
    output logic                      m_llr_tuser,
    output logic                      m_llr_tlast,

    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic [31:0] prdata,
    output logic        pready,
    output logic        pslverr,

    output logic irq,

    output logic [31:0] idle_clocks
);

  localparam hm_build_t BuildCfg = (Build == 0) ? HmBuildLarge : HmBuildSmall;
  localparam int unsigned NumAntennas = BuildCfg.num_antennas;
  localparam int unsigned SampleWidth = 2 * HmAdcWidth;

  logic [HmMaxAntennas-1:0] ant_tvalid;
  logic [HmMaxAntennas-1:0] ant_tready;
  logic [HmMaxAntennas-1:0][SampleWidth-1:0] ant_tdata;

  // Gather antenna streams
  assign ant_tvalid = {s_ant3_tvalid, s_ant2_tvalid, s_ant1_tvalid, s_ant0_tvalid};
  assign ant_tdata = {s_ant3_tdata, s_ant2_tdata, s_ant1_tdata, s_ant0_tdata};

  assign s_ant0_tready = ant_tready[0];
  assign s_ant1_tready = ant_tready[1];
  assign s_ant2_tready = ant_tready[2];
  assign s_ant3_tready = ant_tready[3];

  // Tie off antennas the build does not have
  if (NumAntennas < HmMaxAntennas) begin : g_unused
    assign ant_tready[HmMaxAntennas-1:NumAntennas] = '0;

`ifndef SYNTHESIS
    a_unused_quiet :
    assert property (@(posedge clk) ant_tready[HmMaxAntennas-1:NumAntennas] == '0);
`endif
  end

  hm_top #(
      .Build(BuildCfg)
  ) u_top (
      .clk         (clk),
      .rst_n       (rst_n),
      .presetn     (presetn),
      .s_ant_tvalid(ant_tvalid[NumAntennas-1:0]),
      .s_ant_tready(ant_tready[NumAntennas-1:0]),
      .s_ant_tdata (ant_tdata[NumAntennas-1:0]),
      .agc_gain    (agc_gain),
      .m_llr_tvalid(m_llr_tvalid),
      .m_llr_tready(m_llr_tready),
      .m_llr_tdata (m_llr_tdata),
      .m_llr_tuser (m_llr_tuser),
      .m_llr_tlast (m_llr_tlast),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .irq         (irq)
  );

  // Count clocks since the last transfer
  logic any_transfer;

  assign any_transfer = |(ant_tvalid & ant_tready) || (m_llr_tvalid && m_llr_tready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_clocks <= '0;
    end else if (any_transfer) begin
      idle_clocks <= '0;
    end else if (idle_clocks != '1) begin
      idle_clocks <= idle_clocks + 1'b1;
    end
  end

`ifndef SYNTHESIS
  // Output stream handshake
  a_llr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_llr_tvalid && !m_llr_tready |=> m_llr_tvalid && $stable(
      {m_llr_tdata, m_llr_tuser, m_llr_tlast}
  ));

  // No transfer while in reset
  a_llr_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_llr_tvalid);
  a_ant_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> ant_tready == '0);

  // The APB reset is synchronized on assertion, so pready may follow it by up to three clocks.
  a_apb_reset_quiet :
  assert property (@(posedge clk) !presetn [* 4] |-> !pready);
`endif

endmodule
