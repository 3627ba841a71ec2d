// Detector types

package hm_detect_pkg;

  import hm_pkg::*;

  // Reduced sample and per-vector term widths
  localparam int unsigned HmDetQWidth = 8;
  localparam int unsigned HmDetTermWidth = 18;
  localparam int unsigned HmDetSumWidth = 29;

  // Peak quantity K |P| - (2951 E) >> 12
  localparam int unsigned HmDetPeakWidth = HmDetSumWidth + 2;

  // Gate term and gate sum of the plateau logic
  localparam int unsigned HmDetGateWidth = 37;
  localparam int unsigned HmDetGateSumWidth = 48;

  typedef logic signed [HmDetTermWidth-1:0] hm_det_term_t;
  typedef logic signed [HmDetSumWidth-1:0] hm_det_sum_t;

  // Detection fields of the set in use
  typedef struct packed {
    logic [HmFftLog2Width-1:0]   fft_log2;
    logic [HmThresholdWidth-1:0] threshold;
    logic [HmPlateauWidth-1:0]   plateau;
  } hm_det_fields_t;

  // Lag-product terms of one vector
  typedef struct packed {
    logic                   restart;
    logic                   ok;
    hm_det_fields_t         fields;
    logic [HmTimeWidth-1:0] time_index;
    hm_det_term_t           c_re;
    hm_det_term_t           c_im;
    hm_det_term_t           f;
  } hm_det_vector_t;

  // Window sums of one vector with the terms that entered them
  typedef struct packed {
    logic                     window;
    hm_det_fields_t           fields;
    logic [HmTimeWidth-1:0]   time_index;
    hm_det_sum_t              p_re;
    hm_det_sum_t              p_im;
    logic [HmDetSumWidth-1:0] energy;
    hm_det_term_t             c_re;
    hm_det_term_t             c_im;
    hm_det_term_t             f;
  } hm_det_sums_t;

  // Vector tag carried beside the metric
  typedef struct packed {
    logic [HmTimeWidth-1:0] time_index;
    logic                   window;
    hm_det_fields_t         fields;
  } hm_det_tag_t;

endpackage
