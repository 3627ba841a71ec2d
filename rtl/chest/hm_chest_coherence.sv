// Adjacent-bin coherence sums

module hm_chest_coherence
  import hm_pkg::*;
#(
    parameter  hm_build_t   Build       = HmBuildLarge,
    parameter  int unsigned ValueWidth  = 18,
    localparam int unsigned NumAntennas = Build.num_antennas,
    localparam int unsigned AntIdxWidth = hm_clog2(NumAntennas),
    localparam int unsigned SumWidth    = 2 * ValueWidth + Build.fft_max_log2 + AntIdxWidth + 1
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          start_i,
    input  logic                                          abort_i,
    input  logic                                          beat_valid_i,
    input  logic                                          beat_occupied_i,
    input  logic        [NumAntennas-1:0]                 use_i,
    input  logic signed [NumAntennas-1:0][ValueWidth-1:0] re_i,
    input  logic signed [NumAntennas-1:0][ValueWidth-1:0] im_i,
    output logic                                          busy_o,
    output logic signed [   SumWidth-1:0]                 corr_re_o,
    output logic signed [   SumWidth-1:0]                 corr_im_o,
    output logic signed [   SumWidth-1:0]                 energy_o
);

  localparam int unsigned MultLatency = 2;
  localparam int unsigned ProductWidth = 2 * ValueWidth;
  localparam int unsigned TermWidth = ProductWidth + 1;
  localparam int unsigned TotalWidth = TermWidth + AntIdxWidth + 1;

  // Current and previous bin of every antenna
  logic signed [NumAntennas-1:0][ValueWidth-1:0] cur_re_q;
  logic signed [NumAntennas-1:0][ValueWidth-1:0] cur_im_q;
  logic signed [NumAntennas-1:0][ValueWidth-1:0] prev_re_q;
  logic signed [NumAntennas-1:0][ValueWidth-1:0] prev_im_q;
  logic cur_occupied_q;
  logic pair_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_occupied_q <= 1'b0;
      pair_valid_q   <= 1'b0;
    end else if (abort_i || start_i) begin
      cur_occupied_q <= 1'b0;
      pair_valid_q   <= 1'b0;
    end else begin
      cur_occupied_q <= beat_valid_i && beat_occupied_i;
      pair_valid_q   <= beat_valid_i && beat_occupied_i && cur_occupied_q;
    end
  end

  // Zero the antennas outside the burst
  always_ff @(posedge clk_i) begin
    if (beat_valid_i) begin
      for (int unsigned a = 0; a < NumAntennas; a++) begin
        cur_re_q[a]  <= use_i[a] ? re_i[a] : '0;
        cur_im_q[a]  <= use_i[a] ? im_i[a] : '0;
        prev_re_q[a] <= cur_re_q[a];
        prev_im_q[a] <= cur_im_q[a];
      end
    end
  end

  // Multiply prev times conj(cur) and |prev|^2
  logic signed [ProductWidth-1:0] re_re[NumAntennas];
  logic signed [ProductWidth-1:0] im_im[NumAntennas];
  logic signed [ProductWidth-1:0] im_re[NumAntennas];
  logic signed [ProductWidth-1:0] re_im[NumAntennas];
  logic signed [ProductWidth-1:0] re_sq[NumAntennas];
  logic signed [ProductWidth-1:0] im_sq[NumAntennas];

  for (genvar a = 0; a < NumAntennas; a++) begin : g_mult
    hm_mult #(
        .AWidth(ValueWidth),
        .BWidth(ValueWidth)
    ) u_re_re (
        .clk_i(clk_i),
        .a_i  (prev_re_q[a]),
        .b_i  (cur_re_q[a]),
        .p_o  (re_re[a])
    );

    hm_mult #(
        .AWidth(ValueWidth),
        .BWidth(ValueWidth)
    ) u_im_im (
        .clk_i(clk_i),
        .a_i  (prev_im_q[a]),
        .b_i  (cur_im_q[a]),
        .p_o  (im_im[a])
    );

    hm_mult #(
        .AWidth(ValueWidth),
        .BWidth(ValueWidth)
    ) u_im_re (
        .clk_i(clk_i),
        .a_i  (prev_im_q[a]),
        .b_i  (cur_re_q[a]),
        .p_o  (im_re[a])
    );

    hm_mult #(
        .AWidth(ValueWidth),
        .BWidth(ValueWidth)
    ) u_re_im (
        .clk_i(clk_i),
        .a_i  (prev_re_q[a]),
        .b_i  (cur_im_q[a]),
        .p_o  (re_im[a])
    );

    hm_mult #(
        .AWidth(ValueWidth),
        .BWidth(ValueWidth)
    ) u_re_sq (
        .clk_i(clk_i),
        .a_i  (prev_re_q[a]),
        .b_i  (prev_re_q[a]),
        .p_o  (re_sq[a])
    );

    hm_mult #(
        .AWidth(ValueWidth),
        .BWidth(ValueWidth)
    ) u_im_sq (
        .clk_i(clk_i),
        .a_i  (prev_im_q[a]),
        .b_i  (prev_im_q[a]),
        .p_o  (im_sq[a])
    );
  end

  // Valid chain, cleared by an abort
  logic [MultLatency-1:0] product_valid_q;
  logic term_valid_q;
  logic total_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_valid_q <= '0;
      term_valid_q    <= 1'b0;
      total_valid_q   <= 1'b0;
    end else if (abort_i) begin
      product_valid_q <= '0;
      term_valid_q    <= 1'b0;
      total_valid_q   <= 1'b0;
    end else begin
      product_valid_q <= {product_valid_q[MultLatency-2:0], pair_valid_q};
      term_valid_q    <= product_valid_q[MultLatency-1];
      total_valid_q   <= term_valid_q;
    end
  end

  // Form the terms of each antenna
  logic signed [TermWidth-1:0] term_re_q[NumAntennas];
  logic signed [TermWidth-1:0] term_im_q[NumAntennas];
  logic signed [TermWidth-1:0] term_energy_q[NumAntennas];

  always_ff @(posedge clk_i) begin
    for (int unsigned a = 0; a < NumAntennas; a++) begin
      term_re_q[a]     <= TermWidth'(re_re[a]) + TermWidth'(im_im[a]);
      term_im_q[a]     <= TermWidth'(im_re[a]) - TermWidth'(re_im[a]);
      term_energy_q[a] <= TermWidth'(re_sq[a]) + TermWidth'(im_sq[a]);
    end
  end

  // Add the antennas
  logic signed [TotalWidth-1:0] total_re_q;
  logic signed [TotalWidth-1:0] total_im_q;
  logic signed [TotalWidth-1:0] total_energy_q;

  always_ff @(posedge clk_i) begin
    automatic logic signed [TotalWidth-1:0] sum_re = '0;
    automatic logic signed [TotalWidth-1:0] sum_im = '0;
    automatic logic signed [TotalWidth-1:0] sum_energy = '0;
    for (int unsigned a = 0; a < NumAntennas; a++) begin
      sum_re = sum_re + TotalWidth'(term_re_q[a]);
      sum_im = sum_im + TotalWidth'(term_im_q[a]);
      sum_energy = sum_energy + TotalWidth'(term_energy_q[a]);
    end
    total_re_q <= sum_re;
    total_im_q <= sum_im;
    total_energy_q <= sum_energy;
  end

  // Accumulate over the pass
  logic signed [SumWidth-1:0] corr_re_q;
  logic signed [SumWidth-1:0] corr_im_q;
  logic signed [SumWidth-1:0] energy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_re_q <= '0;
      corr_im_q <= '0;
      energy_q  <= '0;
    end else if (start_i) begin
      corr_re_q <= '0;
      corr_im_q <= '0;
      energy_q  <= '0;
    end else if (total_valid_q) begin
      corr_re_q <= corr_re_q + SumWidth'(total_re_q);
      corr_im_q <= corr_im_q + SumWidth'(total_im_q);
      energy_q  <= energy_q + SumWidth'(total_energy_q);
    end
  end

  assign busy_o = pair_valid_q || (product_valid_q != '0) || term_valid_q || total_valid_q;
  assign corr_re_o = corr_re_q;
  assign corr_im_o = corr_im_q;
  assign energy_o = energy_q;

`ifndef SYNTHESIS
  // Waived because disable iff samples the asynchronous reset at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // A pass starts on an empty pipeline
  a_start_empty :
  assert property (@(posedge clk_i) disable iff (checks_off) start_i |-> !busy_o);
  // The energy sum is never negative
  a_energy_positive :
  assert property (@(posedge clk_i) disable iff (checks_off) !energy_q[SumWidth-1]);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
