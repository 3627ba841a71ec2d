// Two-port RAM wrapper, one read and one write port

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

  // Behavioural array. Arrays over 4,096 bits are mapped to IHP SG13G2 SRAM
  // macros at synthesis, smaller ones stay in flops. The array has no reset.
  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  // Write a word
  always_ff @(posedge clk_i) begin
    if (wen_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  // Read a word. A read of the address written in the same cycle returns the
  // old word.
  always_ff @(posedge clk_i) begin
    if (ren_i) begin
      rdata_q <= mem_q[raddr_i];
    end
  end

  assign rdata_o = rdata_q;

`ifndef SYNTHESIS
  // Check the parameters
  initial begin
    assert (Depth >= 2)
    else $fatal(1, "hm_ram_1r1w: Depth must be at least 2");
    assert (Width >= 1)
    else $fatal(1, "hm_ram_1r1w: Width must be at least 1");
  end

  // Start the checks after the first clock edge, which can meet the random
  // power-up state of the inputs
  bit started;

  initial started = 1'b0;

  always @(posedge clk_i) begin
    started <= 1'b1;
  end

  // verilog_format: off
  // Check the accesses
  a_waddr_range :
  assert property (@(posedge clk_i) disable iff (!started)
      wen_i |-> 32'(waddr_i) < Depth);
  a_raddr_range :
  assert property (@(posedge clk_i) disable iff (!started)
      ren_i |-> 32'(raddr_i) < Depth);
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!started)
      !$isunknown(wen_i) && !$isunknown(ren_i));
  // verilog_format: on
`endif

endmodule
