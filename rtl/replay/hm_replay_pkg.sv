// Replay store types

package hm_replay_pkg;

  import hm_pkg::*;

  // Address widths of the largest build, the small build uses the low bits.
  // A top level without the replay store leaves them unused.
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned HmReplayAddrWidth = 14;
  localparam int unsigned HmReplayTableWidth = 7;
  localparam int unsigned HmReplaySizeWidth = HmReplayAddrWidth + 1;
  localparam int unsigned HmReplayUnitsWidth = HmFrameIdxWidth + 2;
  /* verilator lint_on UNUSEDPARAM */

  // Life of a store entry
  typedef enum logic [1:0] {
    EntryFree    = 2'd0,
    EntryWriting = 2'd1,
    EntryReady   = 2'd2,
    EntryDropped = 2'd3
  } hm_replay_state_e;

  // One stored burst
  typedef struct packed {
    hm_replay_state_e state;
    logic [HmBurstIdWidth-1:0] burst_id;
    logic [HmSlotWidth-1:0] slot;
    logic [HmFftLog2Width-1:0] fft_log2;
    logic [HmCpWidth-1:0] cp_len;
    logic [HmAntIdxWidth:0] antennas;
    logic [HmMaxAntennas-1:0] ant_frame;
    logic [HmFrameIdxWidth-1:0] final_frame;
    logic [HmReplayAddrWidth-1:0] base;
    logic [HmReplaySizeWidth-1:0] size;
    logic [HmReplaySizeWidth-1:0] frame_size;
    logic [HmReplayTableWidth-1:0] table_base;
    logic [HmFrameIdxWidth-1:0] frames;
    logic [HmFrameIdxWidth-1:0] limit;
    logic [HmFrameIdxWidth-1:0] written;
    logic [HmFrameIdxWidth-1:0] recorded;
  } hm_replay_entry_t;

  typedef hm_replay_entry_t [HmReplayEntries-1:0] hm_replay_entries_t;

  // Frame index of a descriptor, 0 for CES1, 1 for CES2, d + 2 for data symbol d
  function automatic logic [HmFrameIdxWidth-1:0] hm_frame_index(
      input hm_frame_kind_e kind, input logic [HmSymIdxWidth-1:0] symbol);
    case (kind)
      HmFrameCes1: return '0;
      HmFrameCes2: return HmFrameIdxWidth'(1);
      default: return HmFrameIdxWidth'(symbol) + HmFrameIdxWidth'(2);
    endcase
  endfunction

endpackage
