// =============================================================================
// cdm_acq_pkg.sv : acquisition constants and helper functions
// =============================================================================

package cdm_acq_pkg;

  import cdm_pkg::*;

  // ---------------------------------------------------------------------------
  // Correlator sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned HYP_N = 8;  // (mode, guard) pairs, mode in bit 2
  localparam int unsigned HYP_W = 3;
  localparam int unsigned LINE_DEPTH = NU_8K;
  localparam int unsigned LINE_ADDR_W = 13;
  localparam int unsigned SUM_W = 28;  // modular cumulative sums
  localparam int unsigned SUMS_2K = 512;  // largest 2K guard
  localparam int unsigned SUMS_8K = 2048;  // largest 8K guard
  localparam int unsigned FILL_SAMPLES = NU_8K + SUMS_8K;
  localparam int unsigned GAMMA_W = 20;  // window correlation after scaling
  localparam int unsigned GAMMA_SHIFT = 7;
  localparam int unsigned ANGLE_W = 16;  // 2^-16 turns
  localparam int unsigned MAG_W = GAMMA_W + 1;
  localparam int unsigned POS_W = 14;  // position in a period, below 10240
  localparam int unsigned LOG_W = 14;  // log2, 5 integer and 8 fraction bits
  localparam int unsigned LOG_FRAC_W = 8;
  localparam int unsigned METRIC_W = 16;  // signed log2 ratio, 8 fraction bits

  localparam logic signed [METRIC_W-1:0] METRIC_MIN = -METRIC_W'(1 << 14);

  // ---------------------------------------------------------------------------
  // Types
  // ---------------------------------------------------------------------------
  // Reduced correlator samples and window sums
  typedef logic signed [ACQ_SAMPLE_W-1:0] small_t;

  typedef struct packed {
    small_t re;
    small_t im;
  } small_cplx_t;

  typedef struct packed {
    logic signed [SUM_W-1:0] re;
    logic signed [SUM_W-1:0] im;
    logic [SUM_W-1:0]        energy;
  } sums_t;

  // Correlator result held across the shared CORDIC
  typedef struct packed {
    logic                      angle;
    logic                      live;
    logic [HYP_W-1:0]          hyp;
    logic [SUM_W-1:0]          energy;
    logic [BB_COUNT_W-1:0]     count;
    logic signed [GAMMA_W-1:0] re;
    logic signed [GAMMA_W-1:0] im;
  } vector_tag_t;

  // Winner decision of the hypothesis tracker
  typedef enum logic [2:0] {
    DECIDE_SEARCH,
    DECIDE_AVERAGE,
    DECIDE_ANGLE,
    DECIDE_WAIT,
    DECIDE_DONE
  } decide_e;

  // Integer offset search
  typedef enum logic [2:0] {
    SEARCH_IDLE,
    SEARCH_FIRST,
    SEARCH_SECOND,
    SEARCH_SETTLE,
    SEARCH_FLUSH,
    SEARCH_DRAIN,
    SEARCH_PICK,
    SEARCH_REPORT
  } search_e;

  // ---------------------------------------------------------------------------
  // Hypothesis geometry
  // ---------------------------------------------------------------------------
  function automatic logic [POS_W-1:0] guard_length(input logic [HYP_W-1:0] hyp);
    logic [POS_W-1:0] base;
    base = hyp[2] ? POS_W'(256) : POS_W'(64);
    return base << hyp[1:0];
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [POS_W-1:0] useful_length(input logic [HYP_W-1:0] hyp);
    return hyp[2] ? POS_W'(NU_8K) : POS_W'(NU_2K);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [POS_W-1:0] period_length(input logic [HYP_W-1:0] hyp);
    return useful_length(hyp) + guard_length(hyp);
  endfunction

  // Edges are consistent when they recur within Nu/64 samples.
  function automatic logic [POS_W-1:0] edge_tolerance(input logic [HYP_W-1:0] hyp);
    return useful_length(hyp) >> 6;
  endfunction

  // ---------------------------------------------------------------------------
  // Logarithm of a register field
  // ---------------------------------------------------------------------------
  // log2 of an 8-bit value in Q4.8, with the same mantissa correction as the
  // datapath, 11/32 * f * (1 - f). Zero reads as zero.
  // The leading one of the normalized value is dropped.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [11:0] log2_field(input logic [7:0] value);
    logic [ 2:0] exponent;
    logic [ 7:0] mantissa;
    logic [ 7:0] normalized;
    logic [19:0] product;
    logic [ 8:0] complement;
    exponent = 3'd0;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      if (value[bit_index]) exponent = 3'(bit_index);
    end
    normalized = value << (3'd7 - exponent);
    mantissa   = {normalized[6:0], 1'b0};
    complement = 9'd256 - {1'b0, mantissa};
    product    = 20'(mantissa) * 20'(complement[7:0]);
    if (complement[8]) product = '0;
    return {1'b0, exponent, mantissa} + 12'((product * 20'd11) >> 13);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
