// =============================================================================
// cdm_outer_descr.sv : energy dispersal removal, 1 + X^14 + X^15
// =============================================================================

module cdm_outer_descr
  import cdm_pkg::*;
  import cdm_outer_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_flush,
    input  logic [ED_SEED_W-1:0] i_ed_seed,
    input  logic                 i_valid,
    input  logic [          7:0] i_byte,
    input  logic                 i_first,
    input  logic                 i_last,
    input  logic                 i_error,
    input  logic                 i_group_start,
    input  logic                 i_doubt,
    input  logic                 i_lock_start,
    output logic                 o_valid,
    output logic [          7:0] o_byte,
    output logic                 o_first,
    output logic                 o_last,
    output logic                 o_error
);

  localparam logic [7:0] TEI_MASK = 8'h80;

  // ---------------------------------------------------------------------------
  // Sequence generator
  // ---------------------------------------------------------------------------
  // Bit i of the register is stage i + 1. Eight steps make one byte, the
  // first step lands on the MSB.
  logic [ED_SEED_W-1:0] prbs_r;
  logic [ED_SEED_W-1:0] prbs_stepped;
  logic [          7:0] prbs_byte;
  logic                 second_r;

  always_comb begin
    prbs_stepped = prbs_r;
    prbs_byte    = '0;
    for (int i = 7; i >= 0; i--) begin
      prbs_byte[i] = prbs_stepped[13] ^ prbs_stepped[14];
      prbs_stepped = {prbs_stepped[13:0], prbs_byte[i]};
    end
  end

  // ---------------------------------------------------------------------------
  // Codewords of doubtful group phase
  // ---------------------------------------------------------------------------
  // A correct codeword whose first byte is not the sync byte that the packet
  // counter expects comes from a dead or slipped stream. It is flagged, and
  // so is every codeword after it until a correct codeword starts a group
  // with 0xB8, or sync is gained again. A codeword tagged doubtful at the
  // deinterleaver output (i_doubt) is flagged too. The flag is decided on
  // the first byte and held over the packet.
  logic [7:0] sync_wanted;
  logic       sync_mismatch;
  logic       good_start;
  logic       doubt_now;
  logic       flag_first;
  logic       doubt_r;
  logic       flag_r;

  assign sync_wanted   = i_group_start ? SYNC_BYTE_INVERTED : SYNC_BYTE;
  assign sync_mismatch = !i_error && (i_byte != sync_wanted);
  assign good_start    = !i_error && i_group_start && (i_byte == SYNC_BYTE_INVERTED);
  assign doubt_now     = sync_mismatch || (doubt_r && !good_start);
  assign flag_first    = i_error || i_doubt || doubt_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || i_lock_start) begin
      doubt_r <= 1'b0;
      flag_r  <= 1'b0;
    end else if (i_valid && i_first) begin
      doubt_r <= doubt_now;
      flag_r  <= flag_first;
    end
  end

  // The group's first sync byte reloads the seed without stepping. The other
  // sync bytes step the generator but are replaced by 0x47.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      prbs_r   <= '0;
      second_r <= 1'b0;
      o_valid  <= 1'b0;
      o_byte   <= '0;
      o_first  <= 1'b0;
      o_last   <= 1'b0;
      o_error  <= 1'b0;
    end else begin
      o_valid <= i_valid;
      if (i_valid) begin
        second_r <= i_first;
        o_first  <= i_first;
        o_last   <= i_last;
        o_error  <= i_first ? flag_first : flag_r;
        if (i_first && i_group_start) begin
          prbs_r <= i_ed_seed;
        end else begin
          prbs_r <= prbs_stepped;
        end
        if (i_first) begin
          o_byte <= SYNC_BYTE;
        end else if (second_r && flag_r) begin
          o_byte <= (i_byte ^ prbs_byte) | TEI_MASK;
        end else begin
          o_byte <= i_byte ^ prbs_byte;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_output_sync;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) o_valid && o_first |-> (o_byte == SYNC_BYTE);
  endproperty
  a_output_sync :
  assert property (p_output_sync)
  else $error("cdm_outer_descr: output sync byte is not 0x47");
`endif

endmodule
