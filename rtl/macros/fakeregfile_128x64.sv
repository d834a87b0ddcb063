// =============================================================================
// fakeregfile_128x64.sv : simulation model of the fakeregfile_128x64 macro
// =============================================================================

// Pin names follow the PDK's LEF and Liberty. The Liberty file states neither
// the polarity of wmask_in nor the read data after an idle read clock or a
// read of the row written in the same clock. The model takes a set mask bit
// as a written bit and makes rdata_out unknown in the other two cases. An
// unknown control or address on an enabled clock spoils the whole array.
module fakeregfile_128x64 (
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out
);

  localparam int unsigned DEPTH = 128;

  logic [63:0] mem_r[DEPTH];

  // ---------------------------------------------------------------------------
  // Write port
  // ---------------------------------------------------------------------------
  always_ff @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int unsigned row = 0; row < DEPTH; row++) begin
        mem_r[row] <= 'x;
      end
    end else if (wen_in) begin
      mem_r[waddr_in] <= (wdata_in & wmask_in) | (mem_r[waddr_in] & ~wmask_in);
    end
  end

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------
  always_ff @(posedge rclk) begin
    if (ren_in !== 1'b1 || $isunknown(raddr_in)) begin
      rdata_out <= 'x;
    end else if (wen_in !== 1'b0 && waddr_in == raddr_in) begin
      rdata_out <= 'x;
    end else begin
      rdata_out <= mem_r[raddr_in];
    end
  end

endmodule
