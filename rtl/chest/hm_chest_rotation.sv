// Common rotation between CES1 and CES2

module hm_chest_rotation
  import hm_pkg::*;
  import hm_chest_pkg::*;
#(
    parameter  hm_build_t   Build       = HmBuildLarge,
    parameter  int unsigned NumBanks    = 2,
    localparam int unsigned NumAntennas = Build.num_antennas,
    localparam int unsigned BankWidth   = hm_clog2(NumBanks),
    localparam int unsigned AntIdxWidth = hm_clog2(NumAntennas),
    localparam int unsigned RotWidth    = 16,
    localparam int unsigned AngleWidth  = 32
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           beat_valid_i,
    input  logic                                           beat_first_i,
    input  logic                                           beat_last_i,
    input  logic                                           beat_counted_i,
    input  logic        [  BankWidth-1:0]                  beat_bank_i,
    input  logic        [AntIdxWidth-1:0]                  beat_antenna_i,
    input  hm_chan_t                                       beat_value_i,
    input  logic        [ HmExpWidth-1:0]                  shift_first_i,
    input  logic        [ HmExpWidth-1:0]                  shift_second_i,
    input  hm_chan_t    [   NumBanks-1:0][NumAntennas-1:0] first_words_i,
    output logic                                           phasor_valid_o,
    output logic        [  BankWidth-1:0]                  phasor_bank_o,
    output logic signed [ AngleWidth-1:0]                  phasor_angle_o,
    output logic signed [   RotWidth-1:0]                  phasor_c_o,
    output logic signed [   RotWidth-1:0]                  phasor_s_o
);

  localparam int unsigned CorrWidth = 2 * HmChanWidth + 1;
  localparam int unsigned SumWidth = 46;
  localparam int unsigned CmultLatency = 4;

  // CES2 beat on its way to the correlator
  typedef struct packed {
    logic first;
    logic last;
    logic counted;
    logic [BankWidth-1:0] bank;
    logic [AntIdxWidth-1:0] antenna;
    logic [HmExpWidth-1:0] shift_first;
    logic [HmExpWidth-1:0] shift_second;
    hm_chan_t value;
  } beat_t;

  // Correlation step of CES2
  typedef struct packed {
    logic first;
    logic last;
    logic counted;
    logic [BankWidth-1:0] bank;
  } corr_tag_t;

  // Wait for the CES1 word, register it, then align both symbols
  logic read_valid_q;
  logic aligned_valid_q;
  beat_t read_beat_q;
  // The antenna has selected the word by this stage
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t aligned_beat_q;
  /* verilator lint_on UNUSEDSIGNAL */
  hm_chan_t first_word_q;
  hm_chan_t first_aligned;
  hm_chan_t second_aligned;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      aligned_valid_q <= 1'b0;
    end else begin
      read_valid_q <= beat_valid_i;
      aligned_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    read_beat_q <= '{
        first: beat_first_i,
        last: beat_last_i,
        counted: beat_counted_i,
        bank: beat_bank_i,
        antenna: beat_antenna_i,
        shift_first: shift_first_i,
        shift_second: shift_second_i,
        value: beat_value_i
    };
    aligned_beat_q <= read_beat_q;
    first_word_q <= first_words_i[read_beat_q.bank][read_beat_q.antenna];
  end

  // Align in front of the multiplier input registers
  assign first_aligned.re  = align_value(first_word_q.re, aligned_beat_q.shift_first);
  assign first_aligned.im  = align_value(first_word_q.im, aligned_beat_q.shift_first);
  assign second_aligned.re = align_value(aligned_beat_q.value.re, aligned_beat_q.shift_second);
  assign second_aligned.im = align_value(aligned_beat_q.value.im, aligned_beat_q.shift_second);

  // Correlate CES2 with CES1
  corr_tag_t corr_tag;
  corr_tag_t corr_tag_out;
  logic corr_valid_out;
  logic signed [CorrWidth-1:0] corr_re;
  logic signed [CorrWidth-1:0] corr_im;

  assign corr_tag = '{
          first: aligned_beat_q.first,
          last: aligned_beat_q.last,
          counted: aligned_beat_q.counted,
          bank: aligned_beat_q.bank
      };

  hm_cmult #(
      .AWidth   (HmChanWidth),
      .BWidth   (HmChanWidth),
      .OutWidth (CorrWidth),
      .Shift    (0),
      .Conjugate(1'b1)
  ) u_corr (
      .clk_i (clk_i),
      .a_re_i(second_aligned.re),
      .a_im_i(second_aligned.im),
      .b_re_i(first_aligned.re),
      .b_im_i(first_aligned.im),
      .p_re_o(corr_re),
      .p_im_o(corr_im)
  );

  hm_valid_delay #(
      .Width(1),
      .Depth(CmultLatency)
  ) u_corr_valid (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (aligned_valid_q),
      .q_o   (corr_valid_out)
  );

  hm_delay #(
      .Width($bits(corr_tag_t)),
      .Depth(CmultLatency)
  ) u_corr_tag (
      .clk_i(clk_i),
      .d_i  (corr_tag),
      .q_o  (corr_tag_out)
  );

  // Sum the correlation and launch the phasor at the last beat
  logic signed [SumWidth-1:0] corr_sum_re_q;
  logic signed [SumWidth-1:0] corr_sum_im_q;
  logic signed [SumWidth-1:0] corr_next_re;
  logic signed [SumWidth-1:0] corr_next_im;
  logic launch_q;
  logic [BankWidth-1:0] launch_bank_q;

  assign corr_next_re = (corr_tag_out.first ? '0 : corr_sum_re_q) +
      (corr_tag_out.counted ? SumWidth'(corr_re) : '0);
  assign corr_next_im = (corr_tag_out.first ? '0 : corr_sum_im_q) +
      (corr_tag_out.counted ? SumWidth'(corr_im) : '0);

  always_ff @(posedge clk_i) begin
    if (corr_valid_out) begin
      corr_sum_re_q <= corr_next_re;
      corr_sum_im_q <= corr_next_im;
      launch_bank_q <= corr_tag_out.bank;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launch_q <= 1'b0;
    end else begin
      launch_q <= corr_valid_out && corr_tag_out.last;
    end
  end

  // Unit phasor of the sum
  // One phasor per burst is needed, so a single micro-rotation stage runs both CORDIC passes
  // in the clocks that the two pipelined CORDICs would take.
  logic phasor_busy;

  hm_chest_phasor #(
      .InWidth(SumWidth),
      .T      (logic [BankWidth-1:0])
  ) u_phasor (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (launch_q),
      .in_user_i  (launch_bank_q),
      .re_i       (corr_sum_re_q),
      .im_i       (corr_sum_im_q),
      .busy_o     (phasor_busy),
      .out_valid_o(phasor_valid_o),
      .out_user_o (phasor_bank_o),
      .angle_o    (phasor_angle_o),
      .cos_o      (phasor_c_o),
      .sin_o      (phasor_s_o)
  );

`ifndef SYNTHESIS
  // Waived because disable iff and reset checks sample rst_ni at the clock
  /* verilator lint_off SYNCASYNCNET */
  // Skip the evaluation at time zero, which sees the random power-up state
  // before the testbench has driven the reset.
  logic checks_off;
  assign checks_off = !rst_ni || $time == 0;

  // A launch names a bank and finds the phasor free
  a_launch_known :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) launch_q |-> !$isunknown(
      launch_bank_q
  ));
  a_launch_free :
  assert property (@(posedge clk_i) disable iff (checks_off || $time == 0) launch_q |-> !phasor_busy);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
