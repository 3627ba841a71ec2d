// Detector bench with a stimulus player
module hm_detect_tb_wrap
  import hm_pkg::*;
#(
    parameter int unsigned Depth = 1 << 23
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            bench_rst_ni,
    input  hm_cfg_slots_t                   cfg_slots_i,
    input  logic          [HmSlotWidth-1:0] active_slot_i,
    input  logic                            det_restart_i,
    input  logic                            play_i,
    input  logic          [            2:0] n_act_i,
    input  logic          [           31:0] restart_at_i,
    output logic                            cand_valid_o,
    output hm_candidate_t                   cand_o,
    output logic                            false_alarm_o,
    output logic                            armed_o,
    output logic                            done_o,
    output logic          [           31:0] position_o,
    output logic          [           31:0] candidates_o,
    output logic          [           31:0] false_alarms_o
);
  logic [2*HmSampleWidth-1:0] stimulus[Depth];
  logic [31:0] length;
  logic [31:0] position_q;
  logic [1:0] antenna_q;
  logic [HmTimeWidth-1:0] time_q;
  logic playing;
  logic restart;
  hm_sample_t sample;

  // Load the stimulus named on the command line
  initial begin
    string path;
    length = 0;
    if ($value$plusargs("stimulus=%s", path)) begin
      void'($value$plusargs("length=%d", length));
      $readmemh(path, stimulus, 0, length - 1);
    end
  end

  // Play one sample per clock, antennas of a vector in order
  // The player has its own reset, so the stream keeps running while the detector is reset.
  assign playing = play_i && (position_q < length);
  assign restart = det_restart_i || (play_i && position_q == restart_at_i);

  always_ff @(posedge clk_i or negedge bench_rst_ni) begin
    if (!bench_rst_ni) begin
      position_q     <= '0;
      antenna_q      <= '0;
      time_q         <= '0;
      candidates_o   <= '0;
      false_alarms_o <= '0;
    end else begin
      if (playing) begin
        position_q <= position_q + 1;
        if (32'(antenna_q) + 1 == 32'(n_act_i)) begin
          antenna_q <= '0;
          time_q    <= time_q + 1'b1;
        end else begin
          antenna_q <= antenna_q + 1'b1;
        end
      end
      candidates_o   <= candidates_o + 32'(cand_valid_o);
      false_alarms_o <= false_alarms_o + 32'(false_alarm_o);
    end
  end

  always_comb begin
    sample             = '0;
    sample.antenna     = antenna_q;
    sample.time_index  = time_q;
    sample.vector_last = (32'(antenna_q) + 1 == 32'(n_act_i));
    sample.re          = stimulus[position_q][2*HmSampleWidth-1:HmSampleWidth];
    sample.im          = stimulus[position_q][HmSampleWidth-1:0];
  end

  assign done_o = play_i && (position_q >= length);
  assign position_o = position_q;

  hm_detect u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_slots_i  (cfg_slots_i),
      .active_slot_i(active_slot_i),
      .det_restart_i(restart),
      .smp_valid_i  (playing),
      .smp_i        (sample),
      .cand_valid_o (cand_valid_o),
      .cand_o       (cand_o),
      .false_alarm_o(false_alarm_o),
      .armed_o      (armed_o)
  );
endmodule
