// FFT delay line

module hm_fft_delay #(
    parameter  int unsigned Width       = 32,
    parameter  int unsigned MaxLength   = 64,
    parameter  int unsigned Unit        = 1,
    localparam int unsigned LengthWidth = hm_pkg::hm_clog2(MaxLength + 1)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic [LengthWidth-1:0] length_i,
    input  logic [      Width-1:0] in_i,
    output logic [      Width-1:0] out_o
);

  localparam int unsigned FlopBits = 4096;
  localparam int unsigned TwoPortDepth = 1024;
  localparam bit UseFlops = (MaxLength * Width) <= FlopBits;
  localparam bit UseTwoPort = !UseFlops && (MaxLength <= TwoPortDepth);

  if (UseFlops) begin : g_flops
    localparam int unsigned Taps = MaxLength / Unit;
    localparam int unsigned TapWidth = hm_pkg::hm_clog2(Taps);
    localparam int unsigned UnitLog2 = $clog2(Unit);

    logic [Width-1:0] line_q[MaxLength];
    logic [Width-1:0] tap_word[Taps];
    logic [TapWidth-1:0] tap;

    // Shift every clock. The length is always a multiple of Unit, so only
    // one word per multiple is tapped and the read mux stays small.
    always_ff @(posedge clk_i) begin
      line_q[0] <= in_i;
      for (int unsigned i = 1; i < MaxLength; i++) begin
        line_q[i] <= line_q[i-1];
      end
    end

    for (genvar t = 0; t < Taps; t++) begin : g_tap
      assign tap_word[t] = line_q[(t+1)*Unit-1];
    end

    assign tap   = TapWidth'((length_i >> UnitLog2) - 1'b1);
    assign out_o = tap_word[tap];

  end else if (UseTwoPort) begin : g_two_port
    localparam int unsigned PointerWidth = hm_pkg::hm_clog2(MaxLength);
    localparam int unsigned Lead = 2;

    logic [PointerWidth-1:0] pointer_q;
    logic [PointerWidth-1:0] pointer;
    logic [PointerWidth-1:0] pointer_next;
    logic [PointerWidth-1:0] read_pointer;
    logic [LengthWidth-1:0] ahead;
    logic [Width-1:0] read_word;
    logic [Width-1:0] out_q;

    // Write at the pointer
    assign pointer = (LengthWidth'(pointer_q) < length_i) ? pointer_q : '0;
    assign pointer_next = ((LengthWidth'(pointer) + 1'b1) >= length_i) ? '0 : pointer + 1'b1;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pointer_q <= '0;
      end else begin
        pointer_q <= pointer_next;
      end
    end

    // Read the word due two clocks ahead. The macro read word is registered
    // before it reaches the butterfly, because its slow-corner access time
    // leaves too little of the cycle for the adders.
    assign ahead = LengthWidth'(pointer) + LengthWidth'(Lead);
    assign read_pointer = (ahead >= length_i) ? PointerWidth'(ahead - length_i) : PointerWidth'(ahead);

    hm_ram_1r1w #(
        .Depth(MaxLength),
        .Width(Width)
    ) u_ram (
        .clk_i  (clk_i),
        .wen_i  (1'b1),
        .waddr_i(pointer),
        .wdata_i(in_i),
        .ren_i  (1'b1),
        .raddr_i(read_pointer),
        .rdata_o(read_word)
    );

    always_ff @(posedge clk_i) begin
      out_q <= read_word;
    end

    assign out_o = out_q;

  end else begin : g_single_port
    localparam int unsigned PairDepth = MaxLength / 2;
    localparam int unsigned PointerWidth = hm_pkg::hm_clog2(PairDepth);

    logic [PointerWidth-1:0] pointer_q;
    logic [PointerWidth-1:0] pointer;
    logic [PointerWidth-1:0] pointer_next;
    logic [PointerWidth-1:0] address;
    logic phase_q;
    logic [Width-1:0] hold_q;
    logic [2*Width-1:0] read_pair;
    logic [2*Width-1:0] pair_q;
    logic [LengthWidth-1:0] pair_count;

    // Pair two words per address; read on even and write on odd clocks
    assign pair_count = length_i >> 1;
    assign pointer = (LengthWidth'(pointer_q) < pair_count) ? pointer_q : '0;
    assign pointer_next = ((LengthWidth'(pointer) + 1'b1) >= pair_count) ? '0 : pointer + 1'b1;
    assign address = phase_q ? pointer : pointer_next;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pointer_q <= '0;
        phase_q   <= 1'b0;
      end else begin
        phase_q   <= !phase_q;
        pointer_q <= phase_q ? pointer_next : pointer;
      end
    end

    always_ff @(posedge clk_i) begin
      if (!phase_q) begin
        hold_q <= in_i;
      end
    end

    hm_ram_sp #(
        .Depth(PairDepth),
        .Width(2 * Width)
    ) u_ram (
        .clk_i  (clk_i),
        .en_i   (1'b1),
        .we_i   (phase_q),
        .addr_i (address),
        .wdata_i({in_i, hold_q}),
        .rdata_o(read_pair)
    );

    // Register the pair in the write clock, one clock after its read. The
    // macro read word never feeds the butterfly directly.
    always_ff @(posedge clk_i) begin
      if (phase_q) begin
        pair_q <= read_pair;
      end
    end

    assign out_o = phase_q ? pair_q[2*Width-1:Width] : pair_q[Width-1:0];
  end

`ifndef SYNTHESIS
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Parameter checks
  initial begin
    assert (MaxLength >= 1)
    else $fatal(1, "hm_fft_delay: MaxLength must be at least 1");
    assert (Unit >= 1 && (Unit & (Unit - 1)) == 0 && MaxLength % Unit == 0)
    else $fatal(1, "hm_fft_delay: Unit must be a power of two dividing MaxLength");
  end

  // Run-time length within the line
  a_length_range :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      length_i >= 1 && 32'(length_i) <= MaxLength);
  a_length_unit :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      32'(length_i) % Unit == 0);
  if (!UseFlops) begin : g_ram_checks
    a_ram_length :
    assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) length_i >= 4 && !length_i[0]);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
