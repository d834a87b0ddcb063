// =============================================================================
// fakeram_256x64.sv : simulation model of the fakeram_256x64 macro
// =============================================================================

// Pin names follow the PDK's LEF and Liberty. The Liberty file states no
// rd_out value after a write or an idle clock, so the model makes it unknown
// there. An unknown control or address on an enabled clock spoils the whole
// array.
module fakeram_256x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  localparam int unsigned DEPTH = 256;

  logic [63:0] mem_r[DEPTH];

  always_ff @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && $isunknown({we_in, addr_in}))) begin
      for (int unsigned row = 0; row < DEPTH; row++) begin
        mem_r[row] <= 'x;
      end
      rd_out <= 'x;
    end else if (ce_in && we_in) begin
      mem_r[addr_in] <= wd_in;
      rd_out         <= 'x;
    end else if (ce_in) begin
      rd_out <= mem_r[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
