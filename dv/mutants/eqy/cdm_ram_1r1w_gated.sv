// =============================================================================
// cdm_ram_1r1w_gated.sv : proof model of the 1R1W RAM ports
// =============================================================================

// The array takes i_wdata only with i_we, so the model passes the data on
// gated and leaves the array to an opaque core. Idle-clock data then stays
// out of the comparison.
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

  logic [WIDTH-1:0] write_data;

  assign write_data = i_we ? i_wdata : '0;

  cdm_ram_1r1w_core #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_core (
      .i_clk  (i_clk),
      .i_we   (i_we),
      .i_waddr(i_waddr),
      .i_wdata(write_data),
      .i_re   (i_re),
      .i_raddr(i_raddr),
      .o_rdata(o_rdata)
  );

endmodule
