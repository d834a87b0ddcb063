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
  // Macro or behavioral array
  // ---------------------------------------------------------------------------
  // With CDM_MACROS defined, as in the layout flow, an array above
  // FLOP_MAX_BITS is tiled from the PDK's macros. A read of the address
  // written in the same clock returns the old word in both forms.
`ifdef CDM_MACROS
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_MACRO = DEPTH * WIDTH > FLOP_MAX_BITS;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // The array is padded to 2^ADDR_W words so that no index passes its end.
  // The padding is never written, and a read past DEPTH returns zero, as the
  // macro form does.
  if (!USE_MACRO) begin : g_array
    logic [WIDTH-1:0] mem_r          [2**ADDR_W];
    logic             write_in_range;
    logic             read_in_range;

    assign write_in_range = 32'(i_waddr) < DEPTH;
    assign read_in_range  = 32'(i_raddr) < DEPTH;

    always_ff @(posedge i_clk) begin
      if (i_we && write_in_range) begin
        mem_r[i_waddr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        o_rdata <= read_in_range ? mem_r[i_raddr] : '0;
      end
    end
  end

`ifdef CDM_MACROS
  if (USE_MACRO) begin : g_macro
    cdm_ram_macro_1r1w #(
        .DEPTH (DEPTH),
        .WIDTH (WIDTH),
        .ADDR_W(ADDR_W)
    ) u_macro (
        .i_clk  (i_clk),
        .i_we   (i_we),
        .i_waddr(i_waddr),
        .i_wdata(i_wdata),
        .i_re   (i_re),
        .i_raddr(i_raddr),
        .o_rdata(o_rdata)
    );
  end
`endif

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
