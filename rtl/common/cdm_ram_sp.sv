// =============================================================================
// cdm_ram_sp.sv : single-port RAM wrapper
// =============================================================================

module cdm_ram_sp #(
    parameter int unsigned DEPTH  = 1024,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // ---------------------------------------------------------------------------
  // Behavioral array
  // ---------------------------------------------------------------------------
  // The layout flow replaces arrays above 4,096 bits with a macro of the same
  // ports. A write leaves o_rdata unchanged, which matches the macro.
  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem_r[i_addr] <= i_wdata;
      end else begin
        o_rdata <= mem_r[i_addr];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2)
    else $error("cdm_ram_sp: DEPTH must be at least 2");
  end

  property p_addr_in_range;
    @(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH);
  endproperty
  a_addr_in_range :
  assert property (p_addr_in_range)
  else $error("cdm_ram_sp: address out of range");
`endif

endmodule
