// =============================================================================
// cdm_outer_rs_syn.sv : RS(204,188) syndromes and codeword store
// =============================================================================

module cdm_outer_rs_syn
  import cdm_pkg::*;
  import cdm_outer_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_flush,
    input  logic                        i_valid,
    input  logic    [              7:0] i_byte,
    input  logic                        i_first,
    input  logic                        i_byte_erase,
    input  logic                        i_group_start,
    input  logic                        i_abort,
    output logic                        o_ram_we,
    output logic    [RS_RAM_ADDR_W-1:0] o_ram_waddr,
    output logic    [              7:0] o_ram_wdata,
    output logic                        o_valid,
    output rs_syn_t                     o_syn
);

  // ---------------------------------------------------------------------------
  // Codeword position
  // ---------------------------------------------------------------------------
  logic                     busy_r;
  logic [   BYTE_IDX_W-1:0] index_r;
  logic [   BYTE_IDX_W-1:0] index;
  logic [    RS_SLOT_W-1:0] slot_r;
  logic [RS_RAM_ADDR_W-1:0] slot_base_r;
  logic                     group_start_r;
  logic                     accept;
  logic                     complete;

  assign accept   = i_valid && (i_first || busy_r);
  assign index    = i_first ? '0 : index_r;
  assign complete = accept && (32'(index) == CODEWORD_BYTES - 1);

  // An abort never meets a byte, because bytes flow only while locked
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      busy_r        <= 1'b0;
      index_r       <= '0;
      slot_r        <= '0;
      slot_base_r   <= '0;
      group_start_r <= 1'b0;
    end else begin
      if (i_abort) begin
        busy_r <= 1'b0;
      end else if (accept) begin
        busy_r  <= !complete;
        index_r <= index + 1'b1;
      end
      if (accept && i_first) begin
        group_start_r <= i_group_start;
      end
      if (complete) begin
        if (32'(slot_r) == RS_SLOTS - 1) begin
          slot_r      <= '0;
          slot_base_r <= '0;
        end else begin
          slot_r      <= slot_r + 1'b1;
          slot_base_r <= slot_base_r + RS_RAM_ADDR_W'(CODEWORD_BYTES);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Codeword store
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_ram_we    <= 1'b0;
      o_ram_waddr <= '0;
      o_ram_wdata <= '0;
    end else begin
      o_ram_we    <= accept;
      o_ram_waddr <= slot_base_r + RS_RAM_ADDR_W'(index);
      o_ram_wdata <= i_byte;
    end
  end

  // ---------------------------------------------------------------------------
  // Syndromes
  // ---------------------------------------------------------------------------
  // Horner's rule, first byte is the highest power: S_j = S_j x alpha^j + r
  gf_t [RS_PARITY-1:0] syndrome_r;
  gf_t [RS_PARITY-1:0] syndrome_nxt;

  always_comb begin
    for (int unsigned j = 0; j < RS_PARITY; j++) begin
      syndrome_nxt[j] = (i_first ? '0 : gf_mul(syndrome_r[j], gf_alpha(j))) ^ i_byte;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      syndrome_r <= '0;
    end else if (accept) begin
      syndrome_r <= syndrome_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Erased bytes
  // ---------------------------------------------------------------------------
  // An erased stretch decodes to a constant bit pattern, and a codeword made
  // wholly of it can pass the syndrome check. A codeword with more than RS_T
  // erased bytes is therefore failed whatever its syndromes.
  logic [BYTE_IDX_W-1:0] erased_r;
  logic [BYTE_IDX_W-1:0] erased_nxt;

  assign erased_nxt = (i_first ? '0 : erased_r) + BYTE_IDX_W'(i_byte_erase);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      erased_r <= '0;
    end else if (accept) begin
      erased_r <= erased_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Handoff
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_valid <= 1'b0;
      o_syn   <= '0;
    end else begin
      o_valid <= complete;
      if (complete) begin
        o_syn.syndrome    <= syndrome_nxt;
        o_syn.erased      <= (32'(erased_nxt) > RS_T);
        o_syn.slot        <= slot_r;
        o_syn.group_start <= i_first ? i_group_start : group_start_r;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_abort_without_byte;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_abort |-> !i_valid;
  endproperty
  a_abort_without_byte :
  assert property (p_abort_without_byte)
  else $error("cdm_outer_rs_syn: abort together with a byte");

  property p_index_in_codeword;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) busy_r |-> (32'(index_r) < CODEWORD_BYTES);
  endproperty
  a_index_in_codeword :
  assert property (p_index_in_codeword)
  else $error("cdm_outer_rs_syn: byte index past the codeword");
`endif

endmodule
