// Channel estimator and tracker helpers

package hm_chest_pkg;

  import hm_pkg::*;

  // Sequence generator of the air interface
  localparam int unsigned SeqPeriod = 127;
  localparam int unsigned SeqIndexWidth = 7;

  // Stored estimate and read-port word of one antenna
  typedef struct packed {
    logic signed [HmChanWidth-1:0] re;
    logic signed [HmChanWidth-1:0] im;
  } hm_chan_t;

  // Build the 127 outputs of the generator from the all-ones state
  function automatic logic [SeqPeriod-1:0] seq_table();
    logic [6:0] state;
    logic feedback;
    logic [SeqPeriod-1:0] bits;
    state = '1;
    bits  = '0;
    for (int unsigned i = 0; i < SeqPeriod; i++) begin
      feedback = state[6] ^ state[3];
      state = {state[5:0], feedback};
      bits[i] = feedback;
    end
    return bits;
  endfunction

  localparam logic [SeqPeriod-1:0] SeqBits = seq_table();

  // Reduce an index modulo 127. Since 128 is 1 modulo 127, the bits above
  // bit 6 are folded in as a plain sum.
  function automatic logic [SeqIndexWidth-1:0] seq_index(input logic [HmBinWidth-1:0] index);
    logic [SeqIndexWidth:0] folded;
    folded = {1'b0, index[SeqIndexWidth-1:0]} +
        (SeqIndexWidth + 1)'(index[HmBinWidth-1:SeqIndexWidth]);
    if (folded >= (SeqIndexWidth + 1)'(SeqPeriod)) begin
      folded = folded - (SeqIndexWidth + 1)'(SeqPeriod);
    end
    return folded[SeqIndexWidth-1:0];
  endfunction

  // Output number index of a fresh generator
  function automatic logic seq_bit(input logic [HmBinWidth-1:0] index);
    return SeqBits[seq_index(index)];
  endfunction

  // Shift right with round half up
  function automatic logic signed [HmChanWidth-1:0] align_value(
      input logic signed [HmChanWidth-1:0] value, input logic [HmExpWidth-1:0] shift);
    logic signed [HmChanWidth:0] rounded;
    if (shift == '0) begin
      return value;
    end
    rounded = (HmChanWidth + 1)'(value) + ((HmChanWidth + 1)'(1) <<< (shift - 1'b1));
    return HmChanWidth'(rounded >>> shift);
  endfunction

  // Reciprocal table for the smoothing divisor, round(2^15 / n)
  localparam int unsigned RecipWidth = 17;

  function automatic logic [RecipWidth-1:0] smooth_recip(input logic [2:0] count);
    case (count)
      3'd1: return 17'd32768;
      3'd2: return 17'd16384;
      3'd3: return 17'd10923;
      3'd4: return 17'd8192;
      3'd5: return 17'd6554;
      3'd6: return 17'd5461;
      3'd7: return 17'd4681;
      default: return 17'd0;
    endcase
  endfunction

endpackage
