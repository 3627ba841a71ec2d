// Pilot tracker types

package hm_track_pkg;
  import hm_pkg::*;

  // Widths
  localparam int unsigned HmTrackPartWidth = HmEqWidth + 1;
  localparam int unsigned HmTrackCenterWidth = HmBinWidth + 1;
  localparam int unsigned HmTrackPairSumWidth = 20;
  localparam int unsigned HmTrackCountWidth = HmPilotCountWidth;
  localparam int unsigned HmTrackLengthWidth = HmBinWidth + 2;
  localparam int unsigned HmTrackSlopeWidth = HmEqWidth;
  localparam int unsigned HmTrackDivisorWidth = 16;
  localparam int unsigned HmTrackFactorWidth = 38;
  localparam int unsigned HmTrackScaleWidth = HmTrackDivisorWidth + 2;
  localparam int unsigned HmTrackProductWidth = HmTrackFactorWidth + HmTrackScaleWidth;
  localparam int unsigned HmTrackRampWidth = 16;
  localparam int unsigned HmTrackTurnedWidth = HmTrackPartWidth + 1;

  // Clocks through the shared reciprocal
  localparam int unsigned HmTrackRecipLatency = 10;

  // Clocks between the last beat of a frame and its correction
  localparam int unsigned HmTrackLatency = 75;

  // Fewest clocks from the last beat of a frame to the first beat of the next
  localparam int unsigned HmTrackFrameGap = 96;

  // Orders land this many data symbols after the frame they come from
  localparam int unsigned HmTrackLead = HmSymbolCredits;

  typedef struct packed {
    logic signed [HmTrackPartWidth-1:0] re;
    logic signed [HmTrackPartWidth-1:0] im;
  } hm_track_part_t;

  // Pilot pair after the difference and sum stage
  typedef struct packed {
    logic first;
    logic last;
    logic bank;
    logic negative;
    logic signed [HmTrackCenterWidth-1:0] center;
    hm_track_part_t delta;
    hm_track_part_t total;
    logic [HmTrackRampWidth-1:0] ramp;
  } hm_track_beat_t;

  // Frame handed to the context stages once its common phase is known
  typedef struct packed {
    logic bank;
    logic replay;
    logic load;
    logic [HmBurstIdWidth-1:0] burst_id;
    logic [HmSymIdxWidth-1:0] symbol;
    logic signed [HmFreqWidth-1:0] freq;
    logic [HmTimeWidth-1:0] first_time;
    logic [HmPhaseWidth-1:0] angle;
    logic [HmFftLog2Width-1:0] fft_log2;
    logic [HmTrackLengthWidth-1:0] length;
    logic [HmTrackPeriodWidth-1:0] period;
    logic signed [HmTrackPairSumWidth-1:0] pair_sum;
    logic [HmTrackCountWidth-1:0] pair_count;
  } hm_track_frame_t;

endpackage
