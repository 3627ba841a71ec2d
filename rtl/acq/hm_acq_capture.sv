// Capture ring of reduced-precision sample vectors

module hm_acq_capture
  import hm_pkg::*;
#(
    parameter hm_build_t Build = HmBuildLarge,
    parameter type sample_t = hm_sample_t,
    localparam int unsigned NumAntennas = Build.num_antennas,
    localparam int unsigned VectorWidth = NumAntennas * 2 * HmCaptureWidth,
    localparam int unsigned BankDepth = 2 ** Build.fft_max_log2,
    localparam int unsigned RingDepth = 2 * BankDepth,
    localparam int unsigned FillWidth = Build.fft_max_log2 + 2
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      sample_valid_i,
    input  sample_t                   sample_i,
    input  logic                      read_a_en_i,
    // Time bits above the ring depth select nothing
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic    [HmTimeWidth-1:0] read_a_time_i,
    input  logic                      read_b_en_i,
    input  logic    [HmTimeWidth-1:0] read_b_time_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic    [VectorWidth-1:0] read_a_data_o,
    output logic    [VectorWidth-1:0] read_b_data_o,
    output logic                      written_o,
    output logic    [HmTimeWidth-1:0] now_time_o,
    output logic    [  FillWidth-1:0] fill_o
);

  localparam int unsigned AddrWidth = Build.fft_max_log2;
  localparam int unsigned ComponentWidth = 2 * HmCaptureWidth;
  localparam logic [FillWidth-1:0] FillMax = FillWidth'(RingDepth - 1);
  localparam int unsigned DropBits = HmSampleWidth - HmCaptureWidth;
  localparam logic signed [HmSampleWidth:0] RoundHalf = (HmSampleWidth + 1)'(1) <<< (DropBits - 1);
  localparam logic signed [HmSampleWidth:0] CaptureMax = (HmSampleWidth + 1)'(2 ** (HmCaptureWidth - 1) - 1);
  localparam logic signed [HmSampleWidth:0] CaptureMin = -(HmSampleWidth + 1)'(2 ** (HmCaptureWidth - 1));

  logic [NumAntennas-1:0][ComponentWidth-1:0] vector_q;
  logic [NumAntennas-1:0][ComponentWidth-1:0] vector_next;
  logic [ComponentWidth-1:0] reduced;
  logic vector_done;
  logic [HmTimeWidth-1:0] now_time_q;
  logic [FillWidth-1:0] fill_q;
  logic written_q;
  logic write_even;
  logic write_odd;
  logic [AddrWidth-1:0] write_addr;
  logic a_is_odd;
  logic b_is_odd;
  logic a_from_odd_q;
  logic b_from_odd_q;
  logic [AddrWidth-1:0] even_addr;
  logic [AddrWidth-1:0] odd_addr;
  logic even_en;
  logic odd_en;
  logic [VectorWidth-1:0] even_data;
  logic [VectorWidth-1:0] odd_data;

  // Round half up by two bits and saturate
  function automatic logic [HmCaptureWidth-1:0] reduce(input logic signed [HmSampleWidth-1:0] x);
    logic signed [HmSampleWidth:0] rounded;
    rounded = ((HmSampleWidth + 1)'(x) + RoundHalf) >>> DropBits;
    if (rounded > CaptureMax) begin
      return CaptureMax[HmCaptureWidth-1:0];
    end else if (rounded < CaptureMin) begin
      return CaptureMin[HmCaptureWidth-1:0];
    end
    return rounded[HmCaptureWidth-1:0];
  endfunction

  assign reduced = {reduce(sample_i.re), reduce(sample_i.im)};

  // Merge the sample into its vector
  always_comb begin
    vector_next = vector_q;
    vector_next[sample_i.antenna] = reduced;
  end

  assign vector_done = sample_valid_i && sample_i.vector_last;

  // Collect one vector, cleared after each write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vector_q <= '0;
    end else if (vector_done) begin
      vector_q <= '0;
    end else if (sample_valid_i) begin
      vector_q <= vector_next;
    end
  end

  // Track the newest vector and the fill
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_time_q <= '0;
      fill_q     <= '0;
      written_q  <= 1'b0;
    end else begin
      written_q <= vector_done;
      if (vector_done) begin
        now_time_q <= sample_i.time_index;
        if (fill_q != FillMax) begin
          fill_q <= fill_q + 1'b1;
        end
      end
    end
  end

  assign write_even = vector_done && !sample_i.time_index[0];
  assign write_odd = vector_done && sample_i.time_index[0];
  assign write_addr = sample_i.time_index[AddrWidth:1];

  // Steer each read to the bank of its parity
  assign a_is_odd = read_a_time_i[0];
  assign b_is_odd = read_b_time_i[0];
  assign even_en = (read_a_en_i && !a_is_odd) || (read_b_en_i && !b_is_odd);
  assign odd_en = (read_a_en_i && a_is_odd) || (read_b_en_i && b_is_odd);
  assign even_addr = (read_a_en_i && !a_is_odd) ? read_a_time_i[AddrWidth:1] :
      read_b_time_i[AddrWidth:1];
  assign odd_addr  = (read_a_en_i && a_is_odd) ? read_a_time_i[AddrWidth:1] :
      read_b_time_i[AddrWidth:1];

  always_ff @(posedge clk_i) begin
    a_from_odd_q <= a_is_odd;
    b_from_odd_q <= b_is_odd;
  end

  // Banks
  hm_ram_1r1w #(
      .Depth(BankDepth),
      .Width(VectorWidth)
  ) u_even_bank (
      .clk_i  (clk_i),
      .wen_i  (write_even),
      .waddr_i(write_addr),
      .wdata_i(vector_next),
      .ren_i  (even_en),
      .raddr_i(even_addr),
      .rdata_o(even_data)
  );

  hm_ram_1r1w #(
      .Depth(BankDepth),
      .Width(VectorWidth)
  ) u_odd_bank (
      .clk_i  (clk_i),
      .wen_i  (write_odd),
      .waddr_i(write_addr),
      .wdata_i(vector_next),
      .ren_i  (odd_en),
      .raddr_i(odd_addr),
      .rdata_o(odd_data)
  );

  assign read_a_data_o = a_from_odd_q ? odd_data : even_data;
  assign read_b_data_o = b_from_odd_q ? odd_data : even_data;
  assign written_o     = written_q;
  assign now_time_o    = now_time_q;
  assign fill_o        = fill_q;

`ifndef SYNTHESIS
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Two reads in one clock must fall in different banks
  a_read_parity :
  assert property (@(posedge clk_i) disable iff (checks_off) read_a_en_i && read_b_en_i |->
      a_is_odd != b_is_odd);
  a_fill_range :
  assert property (@(posedge clk_i) disable iff (checks_off) fill_q <= FillMax);
  a_sample_known :
  assert property (@(posedge clk_i) disable iff (checks_off) sample_valid_i |-> !$isunknown(
      sample_i
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
