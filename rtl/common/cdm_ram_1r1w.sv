// =============================================================================
// cdm_ram_1r1w.sv : one-read one-write RAM wrapper
// =============================================================================

module cdm_ram_1r1w #(
    parameter int unsigned DEPTH  = 1024,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  // ---------------------------------------------------------------------------
  // Behavioral array
  // ---------------------------------------------------------------------------
  // A read of the address written in the same clock returns the old word.
  logic [WIDTH-1:0] mem_r[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_we) begin
      mem_r[i_waddr] <= i_wdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_re) begin
      o_rdata <= mem_r[i_raddr];
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2)
    else $error("cdm_ram_1r1w: DEPTH must be at least 2");
  end

  property p_waddr_in_range;
    @(posedge i_clk) i_we |-> (32'(i_waddr) < DEPTH);
  endproperty
  a_waddr_in_range :
  assert property (p_waddr_in_range)
  else $error("cdm_ram_1r1w: write address out of range");

  property p_raddr_in_range;
    @(posedge i_clk) i_re |-> (32'(i_raddr) < DEPTH);
  endproperty
  a_raddr_in_range :
  assert property (p_raddr_in_range)
  else $error("cdm_ram_1r1w: read address out of range");
`endif

endmodule
