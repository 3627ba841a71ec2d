// Detector window sums

module hm_detect_window
  import hm_pkg::*;
  import hm_detect_pkg::*;
#(
    parameter  hm_build_t   Build      = HmBuildLarge,
    parameter  type         vector_t   = hm_det_vector_t,
    parameter  type         sums_t     = hm_det_sums_t,
    localparam int unsigned FftMaxLog2 = Build.fft_max_log2
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     next_valid_i,
    input  logic    [FftMaxLog2-1:0] next_index_i,
    input  logic                     term_valid_i,
    input  vector_t                  term_i,
    output logic                     sums_valid_o,
    output sums_t                    sums_o
);
  localparam int unsigned TermsDepth = 1 << FftMaxLog2;
  localparam int unsigned TermWidth = HmDetTermWidth;
  localparam int unsigned TermsWidth = 3 * TermWidth;
  localparam int unsigned SumWidth = HmDetSumWidth;
  localparam int unsigned CountWidth = FftMaxLog2 + 2;

  logic term_zero;
  logic [FftMaxLog2-1:0] term_index;
  logic [CountWidth-1:0] term_size;
  logic [TermsWidth-1:0] term_word;
  logic [TermsWidth-1:0] term_old;
  logic [CountWidth-1:0] win_count_q;
  logic [CountWidth-1:0] win_base;
  logic [CountWidth-1:0] valid_count_q;
  logic [CountWidth-1:0] valid_base;
  logic [CountWidth-1:0] valid_count_next;

  // Running sums
  logic s7_valid_q;
  logic s7_restart_q;
  logic s7_subtract_q;
  logic s7_window_q;
  hm_det_fields_t s7_fields_q;
  logic [HmTimeWidth-1:0] s7_time_q;
  logic [TermsWidth-1:0] s7_word_q;
  logic [TermsWidth-1:0] s7_old_q;
  hm_det_term_t old_c_re;
  hm_det_term_t old_c_im;
  hm_det_term_t old_f;
  hm_det_term_t new_c_re;
  hm_det_term_t new_c_im;
  hm_det_term_t new_f;
  logic sums_valid_q;
  logic sums_window_q;
  hm_det_fields_t sums_fields_q;
  logic [HmTimeWidth-1:0] sums_time_q;
  hm_det_sum_t p_re_q;
  hm_det_sum_t p_im_q;
  logic [SumWidth-1:0] energy_q;
  logic [TermsWidth-1:0] sums_term_q;
  hm_det_term_t sums_c_re;
  hm_det_term_t sums_c_im;
  hm_det_term_t sums_f;
  hm_det_sum_t p_re_base;
  hm_det_sum_t p_im_base;
  logic [SumWidth-1:0] energy_base;

  // Mask and count for one FFT size
  function automatic logic [FftMaxLog2-1:0] size_mask(input logic [HmFftLog2Width-1:0] log2);
    return FftMaxLog2'((1 << log2) - 1);
  endfunction

  function automatic logic [CountWidth-1:0] size_count(input logic [HmFftLog2Width-1:0] log2);
    return CountWidth'(1) << log2;
  endfunction

  // Zero the terms while the raw line refills
  assign term_zero = !term_i.ok;
  assign term_word = term_zero ? '0 : {term_i.c_re, term_i.c_im, term_i.f};
  assign term_index = term_i.time_index[FftMaxLog2-1:0] & size_mask(term_i.fields.fft_log2);
  assign term_size = size_count(term_i.fields.fft_log2);

  // Count window terms since the restart vector
  assign win_base = term_i.restart ? '0 : win_count_q;
  assign valid_base = term_i.restart ? '0 : valid_count_q;
  assign valid_count_next = (!term_zero && valid_base < term_size) ? valid_base + 1'b1 : valid_base;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_count_q   <= '0;
      valid_count_q <= '0;
    end else if (term_valid_i) begin
      win_count_q   <= (win_base < term_size) ? win_base + 1'b1 : win_base;
      valid_count_q <= valid_count_next;
    end
  end

  // Store the term and fetch the one leaving the window
  // The read is issued a clock ahead of the write of the same address, so the macro word can
  // be registered before the running sums use it.
  hm_ram_1r1w #(
      .Depth(TermsDepth),
      .Width(TermsWidth)
  ) u_terms (
      .clk_i  (clk_i),
      .wen_i  (term_valid_i),
      .waddr_i(term_index),
      .wdata_i(term_word),
      .ren_i  (next_valid_i),
      .raddr_i(next_index_i),
      .rdata_o(term_old)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s7_valid_q <= 1'b0;
    end else begin
      s7_valid_q <= term_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    s7_restart_q  <= term_i.restart;
    s7_subtract_q <= (win_base >= term_size);
    s7_window_q   <= (valid_count_next >= term_size);
    s7_fields_q   <= term_i.fields;
    s7_time_q     <= term_i.time_index;
    s7_word_q     <= term_word;
    s7_old_q      <= term_old;
  end

  // Add the new term, subtract the old one
  assign {new_c_re, new_c_im, new_f} = s7_word_q;
  assign {old_c_re, old_c_im, old_f} = s7_subtract_q ? s7_old_q : '0;
  assign p_re_base = s7_restart_q ? '0 : p_re_q;
  assign p_im_base = s7_restart_q ? '0 : p_im_q;
  assign energy_base = s7_restart_q ? '0 : energy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sums_valid_q  <= 1'b0;
      sums_window_q <= 1'b0;
      p_re_q        <= '0;
      p_im_q        <= '0;
      energy_q      <= '0;
    end else begin
      sums_valid_q <= s7_valid_q;
      if (s7_valid_q) begin
        sums_window_q <= s7_window_q;
        p_re_q        <= p_re_base + SumWidth'(new_c_re) - SumWidth'(old_c_re);
        p_im_q        <= p_im_base + SumWidth'(new_c_im) - SumWidth'(old_c_im);
        energy_q      <= energy_base + SumWidth'(unsigned'(new_f)) - SumWidth'(unsigned'(old_f));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (s7_valid_q) begin
      sums_time_q   <= s7_time_q;
      sums_fields_q <= s7_fields_q;
      sums_term_q   <= s7_word_q;
    end
  end

  assign {sums_c_re, sums_c_im, sums_f} = sums_term_q;
  assign sums_valid_o = sums_valid_q;
  assign sums_o = '{
          window: sums_window_q,
          fields: sums_fields_q,
          time_index: sums_time_q,
          p_re: p_re_q,
          p_im: p_im_q,
          energy: energy_q,
          c_re: sums_c_re,
          c_im: sums_c_im,
          f: sums_f
      };

`ifndef SYNTHESIS
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Skip the evaluation at time zero, which sees the random power-up state before the
  // testbench drives the reset
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // Counters stay inside the window
  a_win_count_range :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      term_valid_i |-> win_base <= term_size);
  a_valid_count_range :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) valid_count_q <= win_count_q);

  // The early read names the address that the term then writes
  a_read_ahead :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      next_valid_i |=> term_valid_i && term_index == $past(
      next_index_i
  ));
  a_term_announced :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) term_valid_i |-> $past(
      next_valid_i
  ));

  // A restart vector never has a valid window
  a_restart_window :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      s7_valid_q && s7_restart_q |-> !s7_window_q);

  // Sums match their terms, so the metric never exceeds one
  logic [SumWidth:0] abs_re;
  logic [SumWidth:0] abs_im;
  assign abs_re = (SumWidth + 1)'(p_re_q[SumWidth-1] ? -p_re_q : p_re_q);
  assign abs_im = (SumWidth + 1)'(p_im_q[SumWidth-1] ? -p_im_q : p_im_q);

  a_correlation_bound :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0)
      sums_valid_q |-> (abs_re << 1) <= (SumWidth + 1)'(energy_q) &&
      (abs_im << 1) <= (SumWidth + 1)'(energy_q));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
