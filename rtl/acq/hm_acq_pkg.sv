// Acquisition engine types

package hm_acq_pkg;

  import hm_pkg::*;

  localparam int unsigned HmAcqLanes = 4;
  localparam int unsigned HmAcqMaxPasses = 4;
  localparam int unsigned HmAcqPassWidth = 2;
  localparam int unsigned HmAcqPreloadDepth = 3;
  localparam int unsigned HmAcqNormWidth = 16;

  // Read tag, one per side, returned with the data. The valid bit leads.
  typedef struct packed {
    logic valid;
    logic preload;
    logic [1:0] slot;
    logic [HmBinWidth-1:0] lag;
    logic [HmAcqPassWidth-1:0] pass;
  } hm_acq_tag_t;

endpackage
