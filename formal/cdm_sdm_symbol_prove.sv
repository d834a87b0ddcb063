// =============================================================================
// cdm_sdm_symbol_prove.sv : proof harness for the deinterleaver buffer
// =============================================================================

module cdm_sdm_symbol_prove
  import cdm_pkg::*;
  import cdm_sdm_pkg::*;
#(
    parameter int unsigned SPACING = 2
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_flush,
    input logic                       i_eq_valid,
    input eq_beat_t                   i_eq,
    input desc_t                      i_eq_desc,
    input logic     [DATA_CELL_W-1:0] i_hq_data
);

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  logic                        hq_rd;
  mode_e                       hq_mode;
  logic      [DATA_CELL_W-1:0] hq_index;
  logic                        cell_valid;
  sdm_cell_t                   out_cell;
  desc_t                       cell_desc;
  logic      [    COUNT_W-1:0] erased_count;

  cdm_sdm_symbol dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_eq_valid    (i_eq_valid),
      .i_eq          (i_eq),
      .i_eq_desc     (i_eq_desc),
      .o_hq_rd       (hq_rd),
      .o_hq_mode     (hq_mode),
      .o_hq_index    (hq_index),
      .i_hq_data     (i_hq_data),
      .o_cell_valid  (cell_valid),
      .o_cell        (out_cell),
      .o_cell_desc   (cell_desc),
      .o_erased_count(erased_count)
  );

  // ---------------------------------------------------------------------------
  // Buffer port model
  // ---------------------------------------------------------------------------
  // The RAM port is read by hierarchical name. A cell is read at its address
  // in the clock before the next symbol's cell is written there.
  localparam int unsigned GAP_W = $clog2(SPACING + 1);

  logic                   init_r = 1'b1;
  logic                   read_r;
  logic [DATA_CELL_W-1:0] read_addr_r;
  logic                   read_now;
  logic                   write_now;
  logic [      GAP_W-1:0] gap_r;

  assign read_now  = dut.ram_en && !dut.ram_we;
  assign write_now = dut.ram_en && dut.ram_we;

  always_ff @(posedge i_clk) begin
    init_r      <= 1'b0;
    read_r      <= read_now;
    read_addr_r <= dut.ram_addr;
    if (!i_rst_n) begin
      gap_r <= GAP_W'(SPACING);
    end else if (i_eq_valid) begin
      gap_r <= '0;
    end else if (32'(gap_r) < SPACING) begin
      gap_r <= gap_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Assumptions
  // ---------------------------------------------------------------------------
  // Reset first, then data cells at least SPACING clocks apart
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    if (i_eq_valid) begin
      assume (32'(gap_r) + 1 >= SPACING);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!init_r) begin
      a_read_before_write : assert (!write_now || (read_r && (read_addr_r == dut.ram_addr)));
      a_write_in_reset : assert (i_rst_n || !dut.ram_en);
    end
  end

  always_comb begin
    if (!init_r) begin
      c_write : cover (write_now && (read_addr_r == i_hq_data));
      c_flushed_read : cover (read_r && i_flush);
    end
  end

endmodule
