// =============================================================================
// cdm_ram_macro_1r1w.sv : one-read one-write RAM tiled from fakeregfile
// =============================================================================

module cdm_ram_macro_1r1w #(
    parameter int unsigned DEPTH  = 4096,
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

  // fakeregfile_128x64 has the smallest footprint of the register files for
  // every array of the design, so it is the only shape.
  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned SLICES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned WORD_W = SLICES * MACRO_WIDTH;

  // ---------------------------------------------------------------------------
  // Delayed write
  // ---------------------------------------------------------------------------
  // The write reaches the macro one clock late. A read in the same clock as a
  // write then sees the old word in the macro, and a read of the word still
  // pending is served from the write register. The macro never gets a read
  // and a write of one row in the same clock, whose result the PDK does not
  // state.
  logic              pending_we_r;
  logic [ADDR_W-1:0] pending_addr_r;
  logic [ WIDTH-1:0] pending_data_r;

  always_ff @(posedge i_clk) begin
    pending_we_r <= i_we;
    if (i_we) begin
      pending_addr_r <= i_waddr;
      pending_data_r <= i_wdata;
    end
  end

  // ---------------------------------------------------------------------------
  // Bank decode
  // ---------------------------------------------------------------------------
  logic [MACRO_ADDR_W-1:0] write_row;
  logic [MACRO_ADDR_W-1:0] read_row;
  logic [      WORD_W-1:0] word_wdata;
  logic [       BANKS-1:0] write_hit;
  logic [       BANKS-1:0] read_hit;
  logic [       BANKS-1:0] bank_wen;
  logic [       BANKS-1:0] bank_ren;
  logic                    forward;
  logic                    macro_read;

  assign write_row  = MACRO_ADDR_W'(pending_addr_r);
  assign read_row   = MACRO_ADDR_W'(i_raddr);
  assign word_wdata = WORD_W'(pending_data_r);
  assign forward    = i_re && pending_we_r && (i_raddr == pending_addr_r);
  assign macro_read = i_re && !forward;

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      write_hit[bank] = (32'(pending_addr_r) >> MACRO_ADDR_W) == bank;
      read_hit[bank]  = (32'(i_raddr) >> MACRO_ADDR_W) == bank;
    end
  end

  assign bank_wen = pending_we_r ? write_hit : '0;
  assign bank_ren = macro_read ? read_hit : '0;

  // ---------------------------------------------------------------------------
  // Macro array
  // ---------------------------------------------------------------------------
  // wmask_in is tied high. The Liberty file gives the mask no polarity, and a
  // set bit is taken to let its data bit through.
  logic [BANKS-1:0][WORD_W-1:0] bank_rdata;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
      localparam int unsigned LSB = slice * MACRO_WIDTH;

      fakeregfile_128x64 u_macro (
          .wclk     (i_clk),
          .wen_in   (bank_wen[bank]),
          .waddr_in (write_row),
          .wdata_in (word_wdata[LSB+:MACRO_WIDTH]),
          .wmask_in ({MACRO_WIDTH{1'b1}}),
          .rclk     (i_clk),
          .ren_in   (bank_ren[bank]),
          .raddr_in (read_row),
          .rdata_out(bank_rdata[bank][LSB+:MACRO_WIDTH])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Read select
  // ---------------------------------------------------------------------------
  // A read of the word still pending is loaded from the write register.
  cdm_ram_macro_read #(
      .BANKS (BANKS),
      .WIDTH (WIDTH),
      .WORD_W(WORD_W)
  ) u_read (
      .i_clk       (i_clk),
      .i_read      (macro_read),
      .i_read_hit  (read_hit),
      .i_load      (forward),
      .i_load_data (pending_data_r),
      .i_bank_rdata(bank_rdata),
      .o_rdata     (o_rdata)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (BANKS * MACRO_DEPTH >= DEPTH && WORD_W >= WIDTH)
    else $error("cdm_ram_macro_1r1w: tiling smaller than the array");
  end

  property p_no_row_collision;
    @(posedge i_clk) (|(bank_wen & bank_ren)) |-> (write_row != read_row);
  endproperty
  a_no_row_collision :
  assert property (p_no_row_collision)
  else $error("cdm_ram_macro_1r1w: read and write of one macro row");
`endif

endmodule
