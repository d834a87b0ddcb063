// =============================================================================
// cdm_sdm_pkg.sv : demapper private types and constants
// =============================================================================

package cdm_sdm_pkg;

  import cdm_pkg::*;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned BITS_MAX = 6;
  localparam int unsigned BLOCK_BITS_MAX = BLOCK_CELLS * BITS_MAX;  // 756
  localparam int unsigned PERM_ADDR_W = $clog2(BLOCK_BITS_MAX);  // 10
  localparam int unsigned PERM_DATA_W = $clog2(BLOCK_BITS_MAX);  // 10
  localparam int unsigned BLOCK_CELL_W = $clog2(BLOCK_CELLS);  // 7
  localparam int unsigned CELL_COUNT_W = 14;  // beats per symbol, saturating
  localparam int unsigned PUNCTURE_W = 8;  // longest period 7, padded

  // ---------------------------------------------------------------------------
  // Metric arithmetic
  // ---------------------------------------------------------------------------
  // Axis scale sqrt(2), sqrt(10), sqrt(42) with 12 fraction bits, and the
  // metric D with 10 fraction bits in ASK units.
  localparam int unsigned SCALE_W = 16;
  localparam int unsigned SCALE_QPSK = 5793;
  localparam int unsigned SCALE_16QAM = 12953;
  localparam int unsigned SCALE_64QAM = 26545;
  localparam int unsigned METRIC_FRAC_W = 10;
  localparam int unsigned METRIC_W = 17;
  localparam int unsigned PRODUCT_W = 2 * SAMPLE_W;
  localparam int unsigned R_SHIFT = 2 * CELL_UNIT_LOG2 - METRIC_FRAC_W;  // 14
  // soft = D * csi * 4 / 64 with D in 2^-10 units
  localparam int unsigned SOFT_SHIFT = METRIC_FRAC_W + 6 - SOFT_FRAC_W;  // 14
  localparam int unsigned SOFT_PROD_W = METRIC_W + CSI_W + 1;

  // ---------------------------------------------------------------------------
  // Internal streams
  // ---------------------------------------------------------------------------
  // Deinterleaved cell, symbol deinterleaver to demapper
  typedef struct packed {
    logic             first;
    logic             erase;
    cplx_t            z;
    logic [CSI_W-1:0] csi;
  } sdm_cell_t;

  // Run of erased cells owed to the demapper
  typedef struct packed {
    desc_t                   desc;
    logic [DATA_CELL_W-1:0]  start;
    logic [CELL_COUNT_W-1:0] count;
  } sdm_job_t;

  // Description of one full bit-interleaver block
  typedef struct packed {
    logic   symbol_first;
    logic   seq_break;
    const_e constellation;
    rate_e  rate;
  } sdm_block_t;

  // Soft value with its erasure flag, as stored in the block buffer
  typedef struct packed {
    logic  erase;
    soft_t value;
  } sdm_soft_t;

  // Demapper steps of one cell
  typedef enum logic [1:0] {
    DEMAP_IDLE,
    DEMAP_SCALE,
    DEMAP_ROUND,
    DEMAP_BITS
  } demap_state_e;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [CELL_COUNT_W-1:0] cells_per_symbol(mode_e mode);
    return (mode == MODE_8K) ? CELL_COUNT_W'(DATA_CELLS_8K) : CELL_COUNT_W'(DATA_CELLS_2K);
  endfunction

  function automatic logic [2:0] bits_per_cell(const_e constellation);
    unique case (constellation)
      CONST_16QAM: return 3'd4;
      CONST_64QAM: return 3'd6;
      default:     return 3'd2;
    endcase
  endfunction

  // Puncturing rows, bit s is step s of the period, X from the G1 = 171 branch
  function automatic logic [2:0] puncture_period(rate_e rate);
    unique case (rate)
      RATE_2_3: return 3'd2;
      RATE_3_4: return 3'd3;
      RATE_5_6: return 3'd5;
      RATE_7_8: return 3'd7;
      default:  return 3'd1;
    endcase
  endfunction

  function automatic logic [PUNCTURE_W-1:0] puncture_x(rate_e rate);
    unique case (rate)
      RATE_2_3: return 8'b0000_0001;
      RATE_3_4: return 8'b0000_0101;
      RATE_5_6: return 8'b0001_0101;
      RATE_7_8: return 8'b0101_0001;
      default:  return 8'b0000_0001;
    endcase
  endfunction

  function automatic logic [PUNCTURE_W-1:0] puncture_y(rate_e rate);
    unique case (rate)
      RATE_2_3: return 8'b0000_0011;
      RATE_3_4: return 8'b0000_0011;
      RATE_5_6: return 8'b0000_1011;
      RATE_7_8: return 8'b0010_1111;
      default:  return 8'b0000_0001;
    endcase
  endfunction

endpackage
