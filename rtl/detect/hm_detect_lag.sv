// Detector lag products

module hm_detect_lag
  import hm_pkg::*;
  import hm_detect_pkg::*;
#(
    parameter  hm_build_t   Build      = HmBuildLarge,
    parameter  type         sample_t   = hm_sample_t,
    parameter  type         fields_t   = hm_det_fields_t,
    parameter  type         vector_t   = hm_det_vector_t,
    localparam int unsigned FftMaxLog2 = Build.fft_max_log2
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     smp_valid_i,
    input  sample_t                  smp_i,
    input  logic                     restart_i,
    input  logic                     refill_i,
    input  fields_t                  fields_i,
    output logic                     next_valid_o,
    output logic    [FftMaxLog2-1:0] next_index_o,
    output logic                     term_valid_o,
    output vector_t                  term_o
);
  localparam int unsigned NumAnt = Build.num_antennas;
  localparam int unsigned AntWidth = hm_clog2(NumAnt);
  localparam int unsigned RawAddrWidth = FftMaxLog2 + AntWidth;
  localparam int unsigned RawDepth = 1 << RawAddrWidth;
  localparam int unsigned QWidth = HmDetQWidth;
  localparam int unsigned QShift = 4;
  localparam int unsigned QRoundWidth = HmSampleWidth + 1;
  localparam int unsigned RawWidth = 2 * QWidth;
  localparam int unsigned ProdWidth = 2 * QWidth;
  localparam int unsigned PartWidth = ProdWidth + 1;
  localparam int unsigned TermWidth = HmDetTermWidth;
  localparam int unsigned CountWidth = FftMaxLog2 + 2;
  localparam int unsigned MultLatency = 2;
  localparam logic signed [QWidth-1:0] QMax = QWidth'(127);
  localparam logic signed [QWidth-1:0] QMin = -QWidth'(127);

  typedef logic signed [QWidth-1:0] q_t;

  // Raw delay line fill
  logic [CountWidth-1:0] raw_count_q;
  logic [CountWidth-1:0] raw_base;

  // Reduced samples
  logic s1_valid_q;
  logic s1_last_q;
  logic s1_ok;
  logic s1_restart_q;
  logic s1_refill_q;
  logic [AntWidth-1:0] s1_antenna_q;
  logic [HmTimeWidth-1:0] s1_time_q;
  q_t s1_re_q;
  q_t s1_im_q;
  logic [RawAddrWidth-1:0] raw_addr;
  logic [RawWidth-1:0] raw_old;

  logic s2_valid_q;
  logic s2_last_q;
  logic s2_ok_q;
  logic s2_restart_q;
  fields_t s2_fields_q;
  logic [HmTimeWidth-1:0] s2_time_q;
  q_t s2_re_q;
  q_t s2_im_q;
  q_t old_re;
  q_t old_im;

  // Products
  logic signed [ProdWidth-1:0] prod_rr;
  logic signed [ProdWidth-1:0] prod_ii;
  logic signed [ProdWidth-1:0] prod_ir;
  logic signed [ProdWidth-1:0] prod_ri;
  logic signed [ProdWidth-1:0] prod_old_re;
  logic signed [ProdWidth-1:0] prod_old_im;
  logic signed [ProdWidth-1:0] prod_new_re;
  logic signed [ProdWidth-1:0] prod_new_im;
  logic s4_valid;
  logic s4_last;
  logic s4_ok;
  logic s4_restart;
  fields_t s4_fields;
  logic [HmTimeWidth-1:0] s4_time;

  logic s5_valid_q;
  logic s5_last_q;
  logic s5_ok_q;
  logic s5_restart_q;
  fields_t s5_fields_q;
  logic [HmTimeWidth-1:0] s5_time_q;
  hm_det_term_t s5_c_re_q;
  hm_det_term_t s5_c_im_q;
  hm_det_term_t s5_f_q;

  // Vector terms
  logic acc_open_q;
  logic acc_ok_q;
  logic acc_restart_q;
  hm_det_term_t acc_c_re_q;
  hm_det_term_t acc_c_im_q;
  hm_det_term_t acc_f_q;
  hm_det_term_t vec_c_re;
  hm_det_term_t vec_c_im;
  hm_det_term_t vec_f;
  logic vec_ok;
  logic vec_restart;
  logic term_valid_q;
  vector_t term_q;

  // Reduce a component to 8 bits, round half up, symmetric clamp
  function automatic q_t reduce(input logic signed [HmSampleWidth-1:0] x);
    logic signed [QRoundWidth-1:0] rounded;
    logic signed [QRoundWidth-1:0] shifted;
    rounded = QRoundWidth'(x) + QRoundWidth'(1 << (QShift - 1));
    shifted = rounded >>> QShift;
    if (shifted > QRoundWidth'(QMax)) begin
      return QMax;
    end else if (shifted < QRoundWidth'(QMin)) begin
      return QMin;
    end
    return q_t'(shifted);
  endfunction

  // Mask and count for one FFT size
  function automatic logic [FftMaxLog2-1:0] size_mask(input logic [HmFftLog2Width-1:0] log2);
    return FftMaxLog2'((1 << log2) - 1);
  endfunction

  function automatic logic [CountWidth-1:0] size_count(input logic [HmFftLog2Width-1:0] log2);
    return CountWidth'(1) << log2;
  endfunction

  // Count vectors written since the last refill
  assign raw_base = s1_refill_q ? '0 : raw_count_q;
  assign s1_ok = (raw_base >= size_count(fields_i.fft_log2));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_count_q <= '0;
    end else if (s1_valid_q) begin
      raw_count_q <= (s1_last_q && !s1_ok) ? raw_base + 1'b1 : raw_base;
    end
  end

  // Reduce and register the incoming sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= smp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (smp_valid_i) begin
      s1_last_q    <= smp_i.vector_last;
      s1_restart_q <= restart_i;
      s1_refill_q  <= refill_i;
      s1_antenna_q <= AntWidth'(smp_i.antenna);
      s1_time_q    <= smp_i.time_index;
      s1_re_q      <= reduce(smp_i.re);
      s1_im_q      <= reduce(smp_i.im);
    end
  end

  // Store the sample and fetch the one N vectors older
  assign raw_addr = {s1_time_q[FftMaxLog2-1:0] & size_mask(fields_i.fft_log2), s1_antenna_q};

  hm_ram_1r1w #(
      .Depth(RawDepth),
      .Width(RawWidth)
  ) u_raw (
      .clk_i  (clk_i),
      .wen_i  (s1_valid_q),
      .waddr_i(raw_addr),
      .wdata_i({s1_re_q, s1_im_q}),
      .ren_i  (s1_valid_q),
      .raddr_i(raw_addr),
      .rdata_o(raw_old)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_last_q    <= s1_last_q;
    s2_ok_q      <= s1_ok;
    s2_restart_q <= s1_restart_q;
    s2_fields_q  <= fields_i;
    s2_time_q    <= s1_time_q;
    s2_re_q      <= s1_re_q;
    s2_im_q      <= s1_im_q;
  end

  // The multipliers register the raw word before any arithmetic
  assign old_re = q_t'(raw_old[RawWidth-1:QWidth]);
  assign old_im = q_t'(raw_old[QWidth-1:0]);

  // Lag product and energies
  hm_mult #(
      .AWidth(QWidth),
      .BWidth(QWidth)
  ) u_prod_rr (
      .clk_i(clk_i),
      .a_i  (old_re),
      .b_i  (s2_re_q),
      .p_o  (prod_rr)
  );

  hm_mult #(
      .AWidth(QWidth),
      .BWidth(QWidth)
  ) u_prod_ii (
      .clk_i(clk_i),
      .a_i  (old_im),
      .b_i  (s2_im_q),
      .p_o  (prod_ii)
  );

  hm_mult #(
      .AWidth(QWidth),
      .BWidth(QWidth)
  ) u_prod_ir (
      .clk_i(clk_i),
      .a_i  (old_im),
      .b_i  (s2_re_q),
      .p_o  (prod_ir)
  );

  hm_mult #(
      .AWidth(QWidth),
      .BWidth(QWidth)
  ) u_prod_ri (
      .clk_i(clk_i),
      .a_i  (old_re),
      .b_i  (s2_im_q),
      .p_o  (prod_ri)
  );

  hm_mult #(
      .AWidth(QWidth),
      .BWidth(QWidth)
  ) u_prod_old_re (
      .clk_i(clk_i),
      .a_i  (old_re),
      .b_i  (old_re),
      .p_o  (prod_old_re)
  );

  hm_mult #(
      .AWidth(QWidth),
      .BWidth(QWidth)
  ) u_prod_old_im (
      .clk_i(clk_i),
      .a_i  (old_im),
      .b_i  (old_im),
      .p_o  (prod_old_im)
  );

  hm_mult #(
      .AWidth(QWidth),
      .BWidth(QWidth)
  ) u_prod_new_re (
      .clk_i(clk_i),
      .a_i  (s2_re_q),
      .b_i  (s2_re_q),
      .p_o  (prod_new_re)
  );

  hm_mult #(
      .AWidth(QWidth),
      .BWidth(QWidth)
  ) u_prod_new_im (
      .clk_i(clk_i),
      .a_i  (s2_im_q),
      .b_i  (s2_im_q),
      .p_o  (prod_new_im)
  );

  hm_valid_delay #(
      .Width(1),
      .Depth(MultLatency)
  ) u_s4_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (s2_valid_q),
      .q_o   (s4_valid)
  );

  hm_delay #(
      .Width(HmTimeWidth + 3 + $bits(fields_t)),
      .Depth(MultLatency)
  ) u_s4_tag (
      .clk_i(clk_i),
      .d_i  ({s2_time_q, s2_last_q, s2_ok_q, s2_restart_q, s2_fields_q}),
      .q_o  ({s4_time, s4_last, s4_ok, s4_restart, s4_fields})
  );

  // Combine the products of one sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= s4_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    s5_last_q <= s4_last;
    s5_ok_q <= s4_ok;
    s5_restart_q <= s4_restart;
    s5_fields_q <= s4_fields;
    s5_time_q <= s4_time;
    s5_c_re_q <= TermWidth'(PartWidth'(prod_rr) + PartWidth'(prod_ii));
    s5_c_im_q <= TermWidth'(PartWidth'(prod_ir) - PartWidth'(prod_ri));
    s5_f_q    <= TermWidth'(PartWidth'(prod_old_re) + PartWidth'(prod_old_im)) +
        TermWidth'(PartWidth'(prod_new_re) + PartWidth'(prod_new_im));
  end

  // Sum the antennas of one vector
  assign vec_c_re = (acc_open_q ? acc_c_re_q : '0) + s5_c_re_q;
  assign vec_c_im = (acc_open_q ? acc_c_im_q : '0) + s5_c_im_q;
  assign vec_f = (acc_open_q ? acc_f_q : '0) + s5_f_q;
  assign vec_ok = (acc_open_q ? acc_ok_q : 1'b1) && s5_ok_q;
  assign vec_restart = acc_open_q ? acc_restart_q : s5_restart_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_open_q   <= 1'b0;
      term_valid_q <= 1'b0;
    end else begin
      term_valid_q <= s5_valid_q && s5_last_q;
      if (s5_valid_q) begin
        acc_open_q <= !s5_last_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s5_valid_q) begin
      acc_c_re_q <= vec_c_re;
      acc_c_im_q <= vec_c_im;
      acc_f_q <= vec_f;
      acc_ok_q <= vec_ok;
      acc_restart_q <= vec_restart;
      term_q <= '{
          restart: vec_restart,
          ok: vec_ok,
          fields: s5_fields_q,
          time_index: s5_time_q,
          c_re: vec_c_re,
          c_im: vec_c_im,
          f: vec_f
      };
    end
  end

  // Announce the terms address a clock before the vector completes
  assign next_valid_o = s5_valid_q && s5_last_q;
  assign next_index_o = s5_time_q[FftMaxLog2-1:0] & size_mask(s5_fields_q.fft_log2);

  assign term_valid_o = term_valid_q;
  assign term_o = term_q;

  // The sample flags and the upper time bits of the address are not used here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_sample;
  assign unused_sample = ^smp_i;
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Skip the evaluation at time zero, which sees the random power-up state before the
  // testbench drives the reset
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Input samples in range
  a_antenna_range :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      smp_valid_i |-> 32'(smp_i.antenna) < NumAnt);
  a_input_known :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) smp_valid_i |-> !$isunknown(
      smp_i
  ));

  // The fill count never passes N
  a_raw_count_range :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) s1_valid_q |-> raw_base <= size_count(
      fields_i.fft_log2
  ));

  // Every announced vector completes in the next clock
  a_next_then_term :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) next_valid_o |=> term_valid_o);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
