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
  // Macro or behavioral array
  // ---------------------------------------------------------------------------
  // With CDM_MACROS defined, as in the layout flow, an array above
  // FLOP_MAX_BITS is tiled from the PDK's macros. A write leaves o_rdata
  // unchanged in both forms.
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
    logic [WIDTH-1:0] mem_r    [2**ADDR_W];
    logic             in_range;

    assign in_range = 32'(i_addr) < DEPTH;

    always_ff @(posedge i_clk) begin
      if (i_en) begin
        if (i_we) begin
          if (in_range) begin
            mem_r[i_addr] <= i_wdata;
          end
        end else begin
          o_rdata <= in_range ? mem_r[i_addr] : '0;
        end
      end
    end
  end

`ifdef CDM_MACROS
  if (USE_MACRO) begin : g_macro
    cdm_ram_macro_sp #(
        .DEPTH (DEPTH),
        .WIDTH (WIDTH),
        .ADDR_W(ADDR_W)
    ) u_macro (
        .i_clk  (i_clk),
        .i_en   (i_en),
        .i_we   (i_we),
        .i_addr (i_addr),
        .i_wdata(i_wdata),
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
