// =============================================================================
// cdm_outer_pkg.sv : outer decoder constants, types and GF(256) arithmetic
// =============================================================================

package cdm_outer_pkg;

  import cdm_pkg::*;

  // ---------------------------------------------------------------------------
  // Packet and group framing
  // ---------------------------------------------------------------------------
  localparam int unsigned PACKET_BITS = CODEWORD_BYTES * 8;  // 1632
  localparam int unsigned PACKET_BIT_W = 11;
  localparam int unsigned BYTE_IDX_W = 8;
  localparam int unsigned GROUP_W = 3;
  localparam logic [7:0] SYNC_BYTE = 8'h47;
  localparam logic [7:0] SYNC_BYTE_INVERTED = 8'hB8;
  localparam int unsigned RUN_MAX = 15;

  // Sync hold, misses counted in packets, 4 per LSB of the register
  localparam int unsigned HOLD_REG_W = 8;
  localparam int unsigned HOLD_LSB_W = 2;
  localparam int unsigned HOLD_W = HOLD_REG_W + HOLD_LSB_W;
  localparam int unsigned OTHER_W = 4;

  // Packet counter, modulo 8, phased by a 0xB8 and confirmed by the next one
  typedef struct packed {
    logic               phased;
    logic               confirmed;
    logic [GROUP_W-1:0] count;
  } group_state_t;

  // One hunting entry per bit position of the packet
  typedef struct packed {
    logic [3:0]   run;    // consecutive sync bytes, saturating
    group_state_t group;  // packet counter phase at this position
  } hunt_entry_t;

  // ---------------------------------------------------------------------------
  // Forney deinterleaver
  // ---------------------------------------------------------------------------
  localparam int unsigned FORNEY_BRANCHES = 12;
  localparam int unsigned FORNEY_DEPTH = 17;
  localparam int unsigned FORNEY_BYTES = 1122;  // 17 x (11 + 10 + ... + 1)
  localparam int unsigned FORNEY_DELAY = 2244;  // 11 x 204 bytes end to end
  localparam int unsigned FORNEY_ADDR_W = 11;
  localparam int unsigned FORNEY_FILL_W = 12;
  localparam int unsigned BRANCH_W = 4;

  // ---------------------------------------------------------------------------
  // Reed-Solomon RS(204,188), t = 8
  // ---------------------------------------------------------------------------
  localparam int unsigned GF_W = 8;
  localparam logic [8:0] GF_POLY = 9'h11D;  // x^8 + x^4 + x^3 + x^2 + 1
  localparam int unsigned RS_T = 8;
  localparam int unsigned RS_PARITY = 2 * RS_T;
  localparam int unsigned RS_SLOTS = 3;
  localparam int unsigned RS_SLOT_W = 2;
  localparam int unsigned RS_RAM_DEPTH = RS_SLOTS * CODEWORD_BYTES;
  localparam int unsigned RS_RAM_ADDR_W = 10;
  localparam int unsigned RS_DEGREE_W = 5;
  localparam int unsigned RS_ROOT_W = 4;
  localparam int unsigned RS_BITS_W = 7;  // corrected bits per codeword, up to 64

  typedef logic [GF_W-1:0] gf_t;

  // ---------------------------------------------------------------------------
  // Packet FIFO
  // ---------------------------------------------------------------------------
  localparam int unsigned PFIFO_PACKETS = 16;
  localparam int unsigned PFIFO_DEPTH = PFIFO_PACKETS * PACKET_BYTES;  // 3008
  localparam int unsigned PFIFO_ADDR_W = 12;
  localparam int unsigned PFIFO_COUNT_W = 5;
  localparam int unsigned PFIFO_QUEUE = 4;

  // One word of the packet FIFO memory
  typedef struct packed {
    logic       error;
    logic       first;
    logic [7:0] data;
  } pfifo_word_t;

  // ---------------------------------------------------------------------------
  // Stage handoffs
  // ---------------------------------------------------------------------------
  // Syndromes of one codeword, syndrome stage to key equation
  typedef struct packed {
    gf_t [RS_PARITY-1:0]  syndrome;
    logic                 erased;       // more than RS_T bytes from erased bits
    logic [RS_SLOT_W-1:0] slot;
    logic                 group_start;
  } rs_syn_t;

  // Locator and evaluator, key equation to Chien search
  typedef struct packed {
    gf_t [RS_T:0]           lambda;
    gf_t [RS_T-1:0]         omega;
    logic [RS_DEGREE_W-1:0] degree;
    logic                   fail;
    logic [RS_SLOT_W-1:0]   slot;
    logic                   group_start;
  } rs_key_t;

  // Decoder result of one codeword
  typedef struct packed {
    logic                 fail;
    logic [RS_ROOT_W-1:0] bytes;
    logic [RS_BITS_W-1:0] bits;
  } rs_result_t;

  // ---------------------------------------------------------------------------
  // Decoder states
  // ---------------------------------------------------------------------------
  // Key equation solver
  typedef enum logic [1:0] {
    KES_IDLE   = 2'd0,
    KES_DELTA  = 2'd1,
    KES_UPDATE = 2'd2,
    KES_OMEGA  = 2'd3
  } kes_state_e;

  // Chien search and error values
  typedef enum logic [1:0] {
    CHIEN_IDLE   = 2'd0,
    CHIEN_SEARCH = 2'd1,
    CHIEN_VALUE  = 2'd2,
    CHIEN_OUTPUT = 2'd3
  } chien_state_e;

  // ---------------------------------------------------------------------------
  // GF(256) arithmetic
  // ---------------------------------------------------------------------------
  function automatic gf_t gf_mul(input gf_t a, input gf_t b);
    logic [2*GF_W-2:0] product;
    product = '0;
    for (int i = 0; i < GF_W; i++) begin
      if (b[i]) begin
        product = product ^ ((2 * GF_W - 1)'(a) << i);
      end
    end
    for (int i = 2 * GF_W - 2; i >= GF_W; i--) begin
      if (product[i]) begin
        product = product ^ ((2 * GF_W - 1)'(GF_POLY) << (i - GF_W));
      end
    end
    return product[GF_W-1:0];
  endfunction

  function automatic gf_t gf_square(input gf_t a);
    return gf_mul(a, a);
  endfunction

  // alpha^power by square and multiply, for constants only
  function automatic gf_t gf_alpha(input int unsigned power);
    gf_t         value;
    gf_t         base;
    int unsigned exponent;
    value    = 8'h01;
    base     = 8'h02;
    exponent = power % 255;
    for (int i = 0; i < GF_W; i++) begin
      if (((exponent >> i) & 1) != 0) begin
        value = gf_mul(value, base);
      end
      base = gf_square(base);
    end
    return value;
  endfunction

  function automatic logic [3:0] popcount8(input gf_t value);
    logic [3:0] count;
    count = '0;
    for (int i = 0; i < GF_W; i++) begin
      count = count + 4'(value[i]);
    end
    return count;
  endfunction

endpackage
