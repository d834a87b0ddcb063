// =============================================================================
// cdm_ram_sp_gated.sv : proof model of the single-port RAM ports
// =============================================================================

// The array ignores the address, the write enable and the data while i_en is
// low, and the data while i_we is low, so the model passes them on gated and
// leaves the array to an opaque core. Idle-clock values then stay out of the
// comparison.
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

  logic              write;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] write_data;

  assign write      = i_en && i_we;
  assign addr       = i_en ? i_addr : '0;
  assign write_data = write ? i_wdata : '0;

  cdm_ram_sp_core #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_core (
      .i_clk  (i_clk),
      .i_en   (i_en),
      .i_we   (write),
      .i_addr (addr),
      .i_wdata(write_data),
      .o_rdata(o_rdata)
  );

endmodule
