// =============================================================================
// cdm_ram_macro_sp.sv : single-port RAM tiled from fakeram macros
// =============================================================================

module cdm_ram_macro_sp #(
    parameter int unsigned DEPTH  = 4096,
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
  // Shape choice
  // ---------------------------------------------------------------------------
  localparam int unsigned SHAPES = 4;
  localparam int unsigned HALO_NM = 2000;

  function automatic int unsigned shape_depth(int unsigned shape);
    case (shape)
      0:       return 2048;
      1:       return 256;
      2:       return 512;
      default: return 256;
    endcase
  endfunction

  function automatic int unsigned shape_width(int unsigned shape);
    case (shape)
      0:       return 39;
      1:       return 64;
      2:       return 8;
      default: return 32;
    endcase
  endfunction

  // Outline from the LEF, in nm
  function automatic longint unsigned shape_footprint(int unsigned shape);
    longint unsigned x_nm;
    longint unsigned y_nm;
    case (shape)
      0: begin
        x_nm = 20330;
        y_nm = 166600;
      end
      1: begin
        x_nm = 16720;
        y_nm = 42000;
      end
      2: begin
        x_nm = 4180;
        y_nm = 42000;
      end
      default: begin
        x_nm = 8360;
        y_nm = 42000;
      end
    endcase
    return (x_nm + 64'(2 * HALO_NM)) * (y_nm + 64'(2 * HALO_NM));
  endfunction

  // Smallest total footprint with the placement halo, first shape on a tie
  function automatic int unsigned best_shape();
    longint unsigned best_cost;
    longint unsigned cost;
    longint unsigned depth;
    longint unsigned width;
    int unsigned     best;
    best      = 0;
    best_cost = '1;
    for (int unsigned shape = 0; shape < SHAPES; shape++) begin
      depth = 64'(shape_depth(shape));
      width = 64'(shape_width(shape));
      cost  = ((64'(DEPTH) + depth - 1) / depth) * ((64'(WIDTH) + width - 1) / width) *
          shape_footprint(shape);
      if (cost < best_cost) begin
        best      = shape;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  localparam int unsigned SHAPE = best_shape();
  localparam int unsigned MACRO_DEPTH = shape_depth(SHAPE);
  localparam int unsigned MACRO_WIDTH = shape_width(SHAPE);
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned SLICES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned WORD_W = SLICES * MACRO_WIDTH;

  // ---------------------------------------------------------------------------
  // Bank decode
  // ---------------------------------------------------------------------------
  logic [MACRO_ADDR_W-1:0] row;
  logic [       BANKS-1:0] bank_hit;
  logic [       BANKS-1:0] bank_ce;
  logic [      WORD_W-1:0] word_wdata;
  logic                    read;

  assign row        = MACRO_ADDR_W'(i_addr);
  assign word_wdata = WORD_W'(i_wdata);
  assign read       = i_en && !i_we;

  always_comb begin
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      bank_hit[bank] = (32'(i_addr) >> MACRO_ADDR_W) == bank;
    end
  end

  assign bank_ce = i_en ? bank_hit : '0;

  // ---------------------------------------------------------------------------
  // Macro array
  // ---------------------------------------------------------------------------
  logic [BANKS-1:0][WORD_W-1:0] bank_rdata;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
      localparam int unsigned LSB = slice * MACRO_WIDTH;

      if (SHAPE == 0) begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (i_clk),
            .ce_in  (bank_ce[bank]),
            .we_in  (i_we),
            .addr_in(row),
            .wd_in  (word_wdata[LSB+:MACRO_WIDTH]),
            .rd_out (bank_rdata[bank][LSB+:MACRO_WIDTH])
        );
      end else if (SHAPE == 1) begin : g_256x64
        fakeram_256x64 u_macro (
            .clk    (i_clk),
            .ce_in  (bank_ce[bank]),
            .we_in  (i_we),
            .addr_in(row),
            .wd_in  (word_wdata[LSB+:MACRO_WIDTH]),
            .rd_out (bank_rdata[bank][LSB+:MACRO_WIDTH])
        );
      end else if (SHAPE == 2) begin : g_512x8
        fakeram_512x8 u_macro (
            .clk    (i_clk),
            .ce_in  (bank_ce[bank]),
            .we_in  (i_we),
            .addr_in(row),
            .wd_in  (word_wdata[LSB+:MACRO_WIDTH]),
            .rd_out (bank_rdata[bank][LSB+:MACRO_WIDTH])
        );
      end else begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk    (i_clk),
            .ce_in  (bank_ce[bank]),
            .we_in  (i_we),
            .addr_in(row),
            .wd_in  (word_wdata[LSB+:MACRO_WIDTH]),
            .rd_out (bank_rdata[bank][LSB+:MACRO_WIDTH])
        );
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read select
  // ---------------------------------------------------------------------------
  cdm_ram_macro_read #(
      .BANKS (BANKS),
      .WIDTH (WIDTH),
      .WORD_W(WORD_W)
  ) u_read (
      .i_clk       (i_clk),
      .i_read      (read),
      .i_read_hit  (bank_hit),
      .i_load      (1'b0),
      .i_load_data ('0),
      .i_bank_rdata(bank_rdata),
      .o_rdata     (o_rdata)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (BANKS * MACRO_DEPTH >= DEPTH && WORD_W >= WIDTH)
    else $error("cdm_ram_macro_sp: tiling smaller than the array");
  end

  property p_one_bank;
    @(posedge i_clk) $onehot0(
        bank_ce
    );
  endproperty
  a_one_bank :
  assert property (p_one_bank)
  else $error("cdm_ram_macro_sp: more than one bank enabled");
`endif

endmodule
