// =============================================================================
// cdm_sdm_tables.sv : H(q) and bit permutation table bank
// =============================================================================

module cdm_sdm_tables
  import cdm_pkg::*;
  import cdm_sdm_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_flush,
    input  cfg_req_t                   i_cfg_req,
    output cfg_rsp_t                   o_cfg_rsp,
    input  logic                       i_hq_rd,
    input  mode_e                      i_hq_mode,
    input  logic     [DATA_CELL_W-1:0] i_hq_index,
    output logic     [DATA_CELL_W-1:0] o_hq_data,
    input  logic                       i_perm_rd,
    input  const_e                     i_perm_const,
    input  logic     [PERM_ADDR_W-1:0] i_perm_index,
    output logic     [PERM_DATA_W-1:0] o_perm_data
);

  // ---------------------------------------------------------------------------
  // Layout
  // ---------------------------------------------------------------------------
  // The 8K table sits below the 2K table in one RAM, and the three permutation
  // tables share a second RAM in order of size.
  localparam int unsigned HQ_DEPTH = DATA_CELLS_8K + DATA_CELLS_2K;
  localparam int unsigned HQ_ADDR_W = $clog2(HQ_DEPTH);
  localparam int unsigned HQ_BASE_2K = DATA_CELLS_8K;
  localparam int unsigned PERM_SIZE_QPSK = BLOCK_CELLS * 2;
  localparam int unsigned PERM_SIZE_16QAM = BLOCK_CELLS * 4;
  localparam int unsigned PERM_SIZE_64QAM = BLOCK_CELLS * 6;
  localparam int unsigned PERM_DEPTH = PERM_SIZE_QPSK + PERM_SIZE_16QAM + PERM_SIZE_64QAM;
  localparam int unsigned PERM_RAM_W = $clog2(PERM_DEPTH);
  localparam int unsigned PERM_BASE_16QAM = PERM_SIZE_QPSK;
  localparam int unsigned PERM_BASE_64QAM = PERM_SIZE_QPSK + PERM_SIZE_16QAM;

  // ---------------------------------------------------------------------------
  // Request decode
  // ---------------------------------------------------------------------------
  logic                  cfg_hq;
  logic                  cfg_perm;
  logic                  cfg_in_range;
  logic [ HQ_ADDR_W-1:0] cfg_hq_addr;
  logic [PERM_RAM_W-1:0] cfg_perm_addr;
  logic                  cfg_go;
  logic                  rsp_pending_r;
  logic                  rsp_hq_r;
  logic                  rsp_perm_r;

  always_comb begin
    cfg_hq        = 1'b0;
    cfg_perm      = 1'b0;
    cfg_in_range  = 1'b0;
    cfg_hq_addr   = '0;
    cfg_perm_addr = '0;

    unique case (i_cfg_req.table_id)
      TABLE_HQ_2K: begin
        cfg_hq       = 1'b1;
        cfg_in_range = 32'(i_cfg_req.addr) < DATA_CELLS_2K;
        cfg_hq_addr  = HQ_ADDR_W'(HQ_BASE_2K + 32'(i_cfg_req.addr));
      end
      TABLE_HQ_8K: begin
        cfg_hq       = 1'b1;
        cfg_in_range = 32'(i_cfg_req.addr) < DATA_CELLS_8K;
        cfg_hq_addr  = HQ_ADDR_W'(i_cfg_req.addr);
      end
      TABLE_PERM_QPSK: begin
        cfg_perm      = 1'b1;
        cfg_in_range  = 32'(i_cfg_req.addr) < PERM_SIZE_QPSK;
        cfg_perm_addr = PERM_RAM_W'(i_cfg_req.addr);
      end
      TABLE_PERM_16QAM: begin
        cfg_perm      = 1'b1;
        cfg_in_range  = 32'(i_cfg_req.addr) < PERM_SIZE_16QAM;
        cfg_perm_addr = PERM_RAM_W'(PERM_BASE_16QAM + 32'(i_cfg_req.addr));
      end
      TABLE_PERM_64QAM: begin
        cfg_perm      = 1'b1;
        cfg_in_range  = 32'(i_cfg_req.addr) < PERM_SIZE_64QAM;
        cfg_perm_addr = PERM_RAM_W'(PERM_BASE_64QAM + 32'(i_cfg_req.addr));
      end
      default: begin
      end
    endcase
  end

  // A request is taken in a cycle its RAM has no datapath read. Requests for
  // other tables or out of range are answered with zero and change nothing.
  always_comb begin
    cfg_go = 1'b0;
    if (i_cfg_req.valid && !rsp_pending_r) begin
      if (!cfg_in_range) begin
        cfg_go = 1'b1;
      end else if (cfg_hq) begin
        cfg_go = !i_hq_rd;
      end else if (cfg_perm) begin
        cfg_go = !i_perm_rd;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      rsp_pending_r <= 1'b0;
      rsp_hq_r      <= 1'b0;
      rsp_perm_r    <= 1'b0;
    end else begin
      rsp_pending_r <= cfg_go;
      rsp_hq_r      <= cfg_go && cfg_in_range && cfg_hq;
      rsp_perm_r    <= cfg_go && cfg_in_range && cfg_perm;
    end
  end

  // ---------------------------------------------------------------------------
  // H(q) RAM
  // ---------------------------------------------------------------------------
  // RAM enables are held off in reset, so registers that are not yet reset
  // at the first edge cannot reach a table.
  logic                   hq_en;
  logic                   hq_we;
  logic [  HQ_ADDR_W-1:0] hq_addr;
  logic [DATA_CELL_W-1:0] hq_rdata;

  always_comb begin
    hq_en   = i_rst_n && (i_hq_rd || (cfg_go && cfg_in_range && cfg_hq));
    hq_we   = !i_hq_rd && i_cfg_req.write;
    hq_addr = cfg_hq_addr;
    if (i_hq_rd) begin
      hq_addr = (i_hq_mode == MODE_2K) ? HQ_ADDR_W'(HQ_BASE_2K + 32'(i_hq_index))
                                       : HQ_ADDR_W'(i_hq_index);
    end
  end

  cdm_ram_sp #(
      .DEPTH(HQ_DEPTH),
      .WIDTH(DATA_CELL_W)
  ) u_hq_ram (
      .i_clk  (i_clk),
      .i_en   (hq_en),
      .i_we   (hq_we),
      .i_addr (hq_addr),
      .i_wdata(i_cfg_req.wdata[DATA_CELL_W-1:0]),
      .o_rdata(hq_rdata)
  );

  assign o_hq_data = hq_rdata;

  // ---------------------------------------------------------------------------
  // Permutation RAM
  // ---------------------------------------------------------------------------
  logic                   perm_en;
  logic                   perm_we;
  logic [ PERM_RAM_W-1:0] perm_addr;
  logic [PERM_DATA_W-1:0] perm_rdata;

  always_comb begin
    perm_en   = i_rst_n && (i_perm_rd || (cfg_go && cfg_in_range && cfg_perm));
    perm_we   = !i_perm_rd && i_cfg_req.write;
    perm_addr = cfg_perm_addr;
    if (i_perm_rd) begin
      unique case (i_perm_const)
        CONST_16QAM: perm_addr = PERM_RAM_W'(PERM_BASE_16QAM + 32'(i_perm_index));
        CONST_64QAM: perm_addr = PERM_RAM_W'(PERM_BASE_64QAM + 32'(i_perm_index));
        default:     perm_addr = PERM_RAM_W'(i_perm_index);
      endcase
    end
  end

  cdm_ram_sp #(
      .DEPTH(PERM_DEPTH),
      .WIDTH(PERM_DATA_W)
  ) u_perm_ram (
      .i_clk  (i_clk),
      .i_en   (perm_en),
      .i_we   (perm_we),
      .i_addr (perm_addr),
      .i_wdata(i_cfg_req.wdata[PERM_DATA_W-1:0]),
      .o_rdata(perm_rdata)
  );

  assign o_perm_data = perm_rdata;

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  always_comb begin
    o_cfg_rsp.ready = rsp_pending_r;
    o_cfg_rsp.rdata = '0;
    if (rsp_hq_r) begin
      o_cfg_rsp.rdata = 32'(hq_rdata);
    end else if (rsp_perm_r) begin
      o_cfg_rsp.rdata = 32'(perm_rdata);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_ready_one_clock;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) o_cfg_rsp.ready |=> !o_cfg_rsp.ready;
  endproperty
  a_ready_one_clock :
  assert property (p_ready_one_clock)
  else $error("cdm_sdm_tables: ready held for two clocks");

  property p_bank_wait;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (i_cfg_req.valid && !rsp_pending_r) |-> ##[0:BANK_WAIT_MAX-1] cfg_go;
  endproperty
  a_bank_wait :
  assert property (p_bank_wait)
  else $error("cdm_sdm_tables: request not served within the bank wait");
`endif

endmodule
