// =============================================================================
// cdm_sdm.sv : symbol deinterleaver, demapper and depuncturer
// =============================================================================

module cdm_sdm
  import cdm_pkg::*;
  import cdm_sdm_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_flush,
    input  logic        i_eq_valid,
    input  eq_beat_t    i_eq,
    input  desc_t       i_eq_desc,
    input  cfg_req_t    i_cfg_req,
    output cfg_rsp_t    o_cfg_rsp,
    output logic        o_pair_valid,
    input  logic        i_pair_ready,
    output pair_beat_t  o_pair,
    output sdm_status_t o_status
);

  // ---------------------------------------------------------------------------
  // Table bank
  // ---------------------------------------------------------------------------
  logic                     hq_rd;
  mode_e                    hq_mode;
  logic   [DATA_CELL_W-1:0] hq_index;
  logic   [DATA_CELL_W-1:0] hq_data;
  logic                     perm_rd;
  const_e                   perm_const;
  logic   [PERM_ADDR_W-1:0] perm_index;
  logic   [PERM_DATA_W-1:0] perm_data;

  cdm_sdm_tables u_tables (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_cfg_req   (i_cfg_req),
      .o_cfg_rsp   (o_cfg_rsp),
      .i_hq_rd     (hq_rd),
      .i_hq_mode   (hq_mode),
      .i_hq_index  (hq_index),
      .o_hq_data   (hq_data),
      .i_perm_rd   (perm_rd),
      .i_perm_const(perm_const),
      .i_perm_index(perm_index),
      .o_perm_data (perm_data)
  );

  // ---------------------------------------------------------------------------
  // Symbol deinterleaver
  // ---------------------------------------------------------------------------
  logic      cell_valid;
  sdm_cell_t cell_data;
  desc_t     cell_desc;

  cdm_sdm_symbol u_symbol (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_eq_valid    (i_eq_valid),
      .i_eq          (i_eq),
      .i_eq_desc     (i_eq_desc),
      .o_hq_rd       (hq_rd),
      .o_hq_mode     (hq_mode),
      .o_hq_index    (hq_index),
      .i_hq_data     (hq_data),
      .o_cell_valid  (cell_valid),
      .o_cell        (cell_data),
      .o_cell_desc   (cell_desc),
      .o_erased_count(o_status.erased_count)
  );

  // ---------------------------------------------------------------------------
  // Demapper and bit deinterleaver
  // ---------------------------------------------------------------------------
  logic                         block_we;
  logic                         block_bank;
  logic       [PERM_DATA_W-1:0] block_addr;
  sdm_soft_t                    block_wdata;
  logic                         block_done;
  sdm_block_t                   block_info;
  logic       [            1:0] bank_full;

  cdm_sdm_demap u_demap (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_cell_valid (cell_valid),
      .i_cell       (cell_data),
      .i_cell_desc  (cell_desc),
      .o_perm_rd    (perm_rd),
      .o_perm_const (perm_const),
      .o_perm_index (perm_index),
      .i_perm_data  (perm_data),
      .o_block_we   (block_we),
      .o_block_bank (block_bank),
      .o_block_addr (block_addr),
      .o_block_wdata(block_wdata),
      .o_block_done (block_done),
      .o_block_info (block_info),
      .i_bank_full  (bank_full)
  );

  // ---------------------------------------------------------------------------
  // Depuncturer
  // ---------------------------------------------------------------------------
  cdm_sdm_depuncture u_depuncture (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_block_we   (block_we),
      .i_block_bank (block_bank),
      .i_block_addr (block_addr),
      .i_block_wdata(block_wdata),
      .i_block_done (block_done),
      .i_block_info (block_info),
      .o_bank_full  (bank_full),
      .o_pair_valid (o_pair_valid),
      .i_pair_ready (i_pair_ready),
      .o_pair       (o_pair)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_pair_hold;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (o_pair_valid && !i_pair_ready) |=> o_pair_valid;
  endproperty
  a_pair_hold :
  assert property (p_pair_hold)
  else $error("cdm_sdm: pair withdrawn before it was taken");
`endif

endmodule
