// Single-port RAM wrapper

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

  // Behavioural array. Arrays over 4,096 bits are mapped to IHP SG13G2 SRAM
  // macros at synthesis, smaller ones stay in flops. The array has no reset.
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

`ifndef SYNTHESIS
  // Check the parameters
  initial begin
    assert (Depth >= 2)
    else $fatal(1, "hm_ram_sp: Depth must be at least 2");
    assert (Width >= 1)
    else $fatal(1, "hm_ram_sp: Width must be at least 1");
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
  a_addr_range :
  assert property (@(posedge clk_i) disable iff (!started)
      en_i |-> 32'(addr_i) < Depth);
  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!started)
      !$isunknown(en_i) && (!en_i || !$isunknown(we_i)));
  // verilog_format: on
`endif

endmodule
