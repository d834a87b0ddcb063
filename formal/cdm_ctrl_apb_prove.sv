// =============================================================================
// cdm_ctrl_apb_prove.sv : proof harness for the APB slave
// =============================================================================

module cdm_ctrl_apb_prove
  import cdm_pkg::*;
  import cdm_ctrl_pkg::*;
#(
    parameter bit          BANK_BOUND = 1'b1,
    parameter int unsigned AGE_W      = 8
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input logic                      i_psel,
    input logic                      i_penable,
    input logic                      i_pwrite,
    input logic     [APB_ADDR_W-1:0] i_paddr,
    input logic     [APB_DATA_W-1:0] i_pwdata,
    input logic     [APB_STRB_W-1:0] i_pstrb,
    input logic     [APB_DATA_W-1:0] i_reg_rdata,
    input logic                      i_reg_error,
    input logic     [ CARRIER_W-1:0] i_pos_rdata,
    input cfg_rsp_t                  i_sdm_cfg_rsp,
    input cfg_rsp_t                  i_chest_cfg_rsp,
    input cfg_rsp_t                  i_eqm_cfg_rsp
);

  // Wait states allowed per access class, with a bank that answers within
  // BANK_WAIT_MAX clocks or with a silent bank that the watchdog ends
  localparam int unsigned BANK_WAITS = BANK_BOUND ? BANK_WAIT_MAX + 1 : BANK_TIMEOUT;
  localparam int unsigned MERGE_WAITS = 2 * BANK_WAITS;

  // Byte address windows of the address map
  function automatic logic address_error(input logic [APB_ADDR_W-1:0] address, input logic write);
    logic [APB_ADDR_W-1:0] word;
    word = address >> 2;
    unique case (address[17:12])
      6'h00: return 1'b0;
      6'h02: begin
        unique case (address[11:10])
          2'd0: return 32'(word[7:0]) >= 45;
          2'd1: return 32'(word[7:0]) >= 177;
          2'd2: return 32'(word[7:0]) >= 17;
          2'd3: return 32'(word[7:0]) >= 68;
        endcase
      end
      6'h04: return 32'(word[8:0]) >= (address[11] ? 504 : 252);
      6'h05: return 32'(word[9:0]) >= 756;
      6'h08, 6'h09, 6'h0A, 6'h0B, 6'h0C, 6'h0D, 6'h0E, 6'h0F: return 32'(word[12:0]) >= 1512;
      default: begin
        if (address[17:16] == 2'b01) begin
          return 32'(word[13:0]) >= 6048;
        end
        if (address[17:16] == 2'b10) begin
          return 32'(word[13:0]) >= 2048;
        end
        if (address[17:16] == 2'b11) begin
          return write || (32'(word[12:0]) >= (address[15] ? 4096 : 6817));
        end
        return 1'b1;
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  logic                         pready;
  logic      [  APB_DATA_W-1:0] prdata;
  logic                         pslverr;
  logic      [REG_OFFSET_W-1:0] look_offset;
  logic                         look_write;
  logic      [  APB_DATA_W-1:0] look_wdata;
  logic      [  APB_STRB_W-1:0] look_strb;
  list_sel_e                    look_list;
  logic      [ POS_INDEX_W-1:0] look_index;
  logic                         reg_wr;
  logic                         pos_wr;
  logic      [REG_OFFSET_W-1:0] wr_offset;
  list_sel_e                    wr_list;
  logic      [ POS_INDEX_W-1:0] wr_index;
  logic      [  APB_DATA_W-1:0] wr_data;
  logic      [  APB_STRB_W-1:0] wr_strb;
  cfg_req_t                     cfg_req;

  cdm_ctrl_apb dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_psel         (i_psel),
      .i_penable      (i_penable),
      .i_pwrite       (i_pwrite),
      .i_paddr        (i_paddr),
      .i_pwdata       (i_pwdata),
      .i_pstrb        (i_pstrb),
      .o_pready       (pready),
      .o_prdata       (prdata),
      .o_pslverr      (pslverr),
      .o_look_offset  (look_offset),
      .o_look_write   (look_write),
      .o_look_wdata   (look_wdata),
      .o_look_strb    (look_strb),
      .i_reg_rdata    (i_reg_rdata),
      .i_reg_error    (i_reg_error),
      .o_look_list    (look_list),
      .o_look_index   (look_index),
      .i_pos_rdata    (i_pos_rdata),
      .o_reg_wr       (reg_wr),
      .o_pos_wr       (pos_wr),
      .o_wr_offset    (wr_offset),
      .o_wr_list      (wr_list),
      .o_wr_index     (wr_index),
      .o_wr_data      (wr_data),
      .o_wr_strb      (wr_strb),
      .o_cfg_req      (cfg_req),
      .i_sdm_cfg_rsp  (i_sdm_cfg_rsp),
      .i_chest_cfg_rsp(i_chest_cfg_rsp),
      .i_eqm_cfg_rsp  (i_eqm_cfg_rsp)
  );

  // ---------------------------------------------------------------------------
  // Transfer observer
  // ---------------------------------------------------------------------------
  logic                  init_r = 1'b1;
  logic                  after_reset_r;
  logic                  psel_r;
  logic                  penable_r;
  logic                  pready_r;
  logic                  pwrite_r;
  logic [APB_ADDR_W-1:0] paddr_r;
  logic [APB_DATA_W-1:0] pwdata_r;
  logic [APB_STRB_W-1:0] pstrb_r;
  logic                  busy_r;
  logic [     AGE_W-1:0] age_r;
  logic [     AGE_W-1:0] wait_max_r;
  logic                  local_r;
  logic                  local_error_r;
  logic                  address_error_r;
  logic                  request_seen_r;
  logic                  bank_write_seen_r;
  logic                  start;
  logic                  complete;
  logic                  local_access;
  logic                  partial_write;
  logic                  empty_write;
  logic [     AGE_W-1:0] wait_max;

  assign start         = i_rst_n && i_psel && !busy_r;
  assign complete      = busy_r && pready;
  assign local_access  = (i_paddr[17:12] == 6'h00) || (i_paddr[17:12] == 6'h02);
  assign partial_write = i_pwrite && (i_pstrb != '0) && (i_pstrb != '1);
  assign empty_write   = i_pwrite && (i_pstrb == '0);

  always_comb begin
    if (local_access || address_error(i_paddr, i_pwrite) || empty_write) begin
      wait_max = '0;
    end else if (partial_write) begin
      wait_max = AGE_W'(MERGE_WAITS);
    end else begin
      wait_max = AGE_W'(BANK_WAITS);
    end
  end

  always_ff @(posedge i_clk) begin
    init_r        <= 1'b0;
    after_reset_r <= !i_rst_n;
    psel_r        <= i_psel;
    penable_r     <= i_penable;
    pready_r      <= pready;
    pwrite_r      <= i_pwrite;
    paddr_r       <= i_paddr;
    pwdata_r      <= i_pwdata;
    pstrb_r       <= i_pstrb;

    if (!i_rst_n || complete) begin
      busy_r <= 1'b0;
    end else if (start) begin
      busy_r            <= 1'b1;
      age_r             <= AGE_W'(1);
      wait_max_r        <= wait_max;
      local_r           <= local_access;
      local_error_r     <= (i_paddr[17:12] == 6'h00) && i_reg_error;
      address_error_r   <= address_error(i_paddr, i_pwrite);
      request_seen_r    <= 1'b0;
      bank_write_seen_r <= 1'b0;
    end else if (busy_r) begin
      age_r <= age_r + 1'b1;
      if (cfg_req.valid) begin
        request_seen_r <= 1'b1;
      end
      if (cfg_req.valid && cfg_req.write) begin
        bank_write_seen_r <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bank model
  // ---------------------------------------------------------------------------
  // The owning bank answers a request within BANK_WAIT_MAX clocks of its first
  // clock. The other banks are left free, because their answers must be ignored.
  cfg_rsp_t             owner_rsp;
  logic     [AGE_W-1:0] request_age_r;

  always_comb begin
    unique case (cfg_req.table_id)
      TABLE_INTERP:                     owner_rsp = i_chest_cfg_rsp;
      TABLE_CARRIER_MER, TABLE_CAPTURE: owner_rsp = i_eqm_cfg_rsp;
      default:                          owner_rsp = i_sdm_cfg_rsp;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !cfg_req.valid || owner_rsp.ready) begin
      request_age_r <= '0;
    end else begin
      request_age_r <= request_age_r + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Assumptions
  // ---------------------------------------------------------------------------
  logic held;

  // Setup and waiting access cycles are followed by an access cycle with the
  // same transfer. A master may hold an access cycle through a reset.
  assign held = psel_r && !(penable_r && pready_r) && !after_reset_r;

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end else if (i_rst_n) begin
      if (i_penable) begin
        assume (i_psel);
        assume (held || after_reset_r);
      end
      if (held) begin
        assume (i_psel && i_penable);
        assume (i_paddr == paddr_r);
        assume (i_pwrite == pwrite_r);
        assume (!i_pwrite || ((i_pwdata == pwdata_r) && (i_pstrb == pstrb_r)));
      end
      if (BANK_BOUND) begin
        assume (!owner_rsp.ready || cfg_req.valid);
        if (cfg_req.valid && (32'(request_age_r) == BANK_WAIT_MAX)) begin
          assume (owner_rsp.ready);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  always_comb begin
    if (!init_r && i_rst_n) begin
      a_progress :
      assert (!busy_r || (age_r < wait_max_r + 1'b1) || (age_r == wait_max_r + 1'b1 && pready));
      a_ready_in_access : assert (!pready || (busy_r && i_psel && i_penable));
      a_error_in_completion : assert (!pslverr || pready);
      a_rdata_in_read : assert ((prdata == '0) || (pready && !i_pwrite && !pslverr));
      a_write_in_completion : assert (!(reg_wr || pos_wr) || (pready && i_pwrite && !pslverr));
      a_error_no_write : assert (!(complete && pslverr) || (!BANK_BOUND || !bank_write_seen_r));
      a_address_error : assert (!(complete && address_error_r) || (pslverr && !request_seen_r));
      a_local_error :
      assert (!(complete && local_r && !address_error_r) || (pslverr == local_error_r));
      a_bank_clean : assert (!(complete && !local_r && !address_error_r && BANK_BOUND) || !pslverr);
      a_request_in_transfer : assert (!cfg_req.valid || busy_r);
    end
  end

  always_comb begin
    if (!init_r && i_rst_n) begin
      c_merge_write : cover (complete && (age_r > 4) && i_pwrite && bank_write_seen_r);
    end
  end

  if (!BANK_BOUND) begin : g_watchdog_cover
    always_comb begin
      if (!init_r && i_rst_n) begin
        c_watchdog : cover (complete && pslverr && !local_r && !address_error_r);
      end
    end
  end

endmodule
