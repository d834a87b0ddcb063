// =============================================================================
// cdm_ctrl_apb.sv : APB4 slave, address decode and bank access
// =============================================================================

module cdm_ctrl_apb
  import cdm_pkg::*;
  import cdm_ctrl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_STRB_W-1:0] i_pstrb,
    output logic                  o_pready,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pslverr,

    // register and position list lookup in the setup cycle
    output logic      [REG_OFFSET_W-1:0] o_look_offset,
    output logic                         o_look_write,
    output logic      [  APB_DATA_W-1:0] o_look_wdata,
    output logic      [  APB_STRB_W-1:0] o_look_strb,
    input  logic      [  APB_DATA_W-1:0] i_reg_rdata,
    input  logic                         i_reg_error,
    output list_sel_e                    o_look_list,
    output logic      [ POS_INDEX_W-1:0] o_look_index,
    input  logic      [   CARRIER_W-1:0] i_pos_rdata,

    // local write in the completing cycle
    output logic                         o_reg_wr,
    output logic                         o_pos_wr,
    output logic      [REG_OFFSET_W-1:0] o_wr_offset,
    output list_sel_e                    o_wr_list,
    output logic      [ POS_INDEX_W-1:0] o_wr_index,
    output logic      [  APB_DATA_W-1:0] o_wr_data,
    output logic      [  APB_STRB_W-1:0] o_wr_strb,

    // configuration bus
    output cfg_req_t o_cfg_req,
    input  cfg_rsp_t i_sdm_cfg_rsp,
    input  cfg_rsp_t i_chest_cfg_rsp,
    input  cfg_rsp_t i_eqm_cfg_rsp
);

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  region_e        look_region;
  table_e         look_table;
  logic    [13:0] look_word;
  logic           look_in_range;
  logic           look_read_only;

  always_comb begin
    look_region    = REGION_NONE;
    look_table     = TABLE_HQ_2K;
    look_word      = '0;
    look_in_range  = 1'b0;
    look_read_only = 1'b0;

    if (i_paddr[17:12] == 6'h00) begin
      look_region   = REGION_REG;
      look_in_range = 1'b1;
    end else if (i_paddr[17:12] == 6'h02) begin
      look_region = REGION_POS;
      unique case (list_sel_e'(i_paddr[11:10]))
        LIST_CP_2K:  look_in_range = (32'(i_paddr[9:2]) < CP_COUNT_2K);
        LIST_CP_8K:  look_in_range = (32'(i_paddr[9:2]) < CP_COUNT_8K);
        LIST_TPS_2K: look_in_range = (32'(i_paddr[9:2]) < TPS_COUNT_2K);
        LIST_TPS_8K: look_in_range = (32'(i_paddr[9:2]) < TPS_COUNT_8K);
      endcase
    end else if (i_paddr[17:13] == 5'b00010) begin
      look_region = REGION_BANK;
      if (!i_paddr[12]) begin
        look_word = {5'b0, i_paddr[10:2]};
        if (!i_paddr[11]) begin
          look_table    = TABLE_PERM_QPSK;
          look_in_range = (32'(look_word) < PERM_QPSK_WORDS);
        end else begin
          look_table    = TABLE_PERM_16QAM;
          look_in_range = (32'(look_word) < PERM_16QAM_WORDS);
        end
      end else begin
        look_word     = {4'b0, i_paddr[11:2]};
        look_table    = TABLE_PERM_64QAM;
        look_in_range = (32'(look_word) < PERM_64QAM_WORDS);
      end
    end else if (i_paddr[17:15] == 3'b001) begin
      look_region   = REGION_BANK;
      look_table    = TABLE_HQ_2K;
      look_word     = {1'b0, i_paddr[14:2]};
      look_in_range = (32'(look_word) < DATA_CELLS_2K);
    end else if (i_paddr[17:16] == 2'b01) begin
      look_region   = REGION_BANK;
      look_table    = TABLE_HQ_8K;
      look_word     = i_paddr[15:2];
      look_in_range = (32'(look_word) < DATA_CELLS_8K);
    end else if (i_paddr[17:16] == 2'b10) begin
      look_region   = REGION_BANK;
      look_table    = TABLE_INTERP;
      look_word     = i_paddr[15:2];
      look_in_range = (32'(look_word) < INTERP_WORDS);
    end else if (i_paddr[17:16] == 2'b11) begin
      look_region    = REGION_BANK;
      look_word      = {1'b0, i_paddr[14:2]};
      look_read_only = 1'b1;
      if (!i_paddr[15]) begin
        look_table    = TABLE_CARRIER_MER;
        look_in_range = (32'(look_word) < CARRIER_MER_WORDS);
      end else begin
        look_table    = TABLE_CAPTURE;
        look_in_range = (32'(look_word) < CAPTURE_WORDS);
      end
    end
  end

  function automatic bank_e bank_of(input table_e table_id);
    unique case (table_id)
      TABLE_INTERP:                     bank_of = BANK_CHEST;
      TABLE_CARRIER_MER, TABLE_CAPTURE: bank_of = BANK_EQM;
      default:                          bank_of = BANK_SDM;
    endcase
  endfunction

  assign o_look_offset = {i_paddr[REG_OFFSET_W-1:2], 2'b00};
  assign o_look_write  = i_pwrite;
  assign o_look_wdata  = i_pwdata;
  assign o_look_strb   = i_pstrb;
  assign o_look_list   = list_sel_e'(i_paddr[11:10]);
  assign o_look_index  = i_paddr[9:2];

  // ---------------------------------------------------------------------------
  // Transfer state
  // ---------------------------------------------------------------------------
  apb_state_e                    state_r;
  apb_state_e                    state_nxt;
  region_e                       region_r;
  region_e                       region_nxt;
  logic                          write_r;
  logic                          write_nxt;
  logic                          error_r;
  logic                          error_nxt;
  logic       [  APB_ADDR_W-1:0] addr_r;
  logic       [  APB_ADDR_W-1:0] addr_nxt;
  logic       [  APB_DATA_W-1:0] wdata_r;
  logic       [  APB_DATA_W-1:0] wdata_nxt;
  logic       [  APB_STRB_W-1:0] strb_r;
  logic       [  APB_STRB_W-1:0] strb_nxt;
  logic                          pready_r;
  logic                          pready_nxt;
  logic       [  APB_DATA_W-1:0] prdata_r;
  logic       [  APB_DATA_W-1:0] prdata_nxt;
  logic                          pslverr_r;
  logic                          pslverr_nxt;
  cfg_req_t                      req_r;
  cfg_req_t                      req_nxt;
  bank_e                         bank_r;
  bank_e                         bank_nxt;
  logic                          merge_r;
  logic                          merge_nxt;
  logic       [BANK_TIMER_W-1:0] timer_r;
  logic       [BANK_TIMER_W-1:0] timer_nxt;
  cfg_rsp_t                      rsp;
  logic       [  APB_DATA_W-1:0] merged;
  logic       [  APB_DATA_W-1:0] byte_mask;

  always_comb begin
    unique case (bank_r)
      BANK_CHEST: rsp = i_chest_cfg_rsp;
      BANK_EQM:   rsp = i_eqm_cfg_rsp;
      default:    rsp = i_sdm_cfg_rsp;
    endcase
  end

  always_comb begin
    for (int lane = 0; lane < APB_STRB_W; lane++) begin
      byte_mask[8*lane+:8] = {8{strb_r[lane]}};
    end
  end

  assign merged = (rsp.rdata & ~byte_mask) | (wdata_r & byte_mask);

  always_comb begin
    state_nxt   = state_r;
    region_nxt  = region_r;
    write_nxt   = write_r;
    error_nxt   = error_r;
    addr_nxt    = addr_r;
    wdata_nxt   = wdata_r;
    strb_nxt    = strb_r;
    pready_nxt  = 1'b0;
    prdata_nxt  = '0;
    pslverr_nxt = 1'b0;
    req_nxt     = req_r;
    bank_nxt    = bank_r;
    merge_nxt   = merge_r;
    timer_nxt   = '0;

    unique case (state_r)
      APB_IDLE: begin
        if (i_psel) begin
          region_nxt = look_region;
          write_nxt  = i_pwrite;
          addr_nxt   = i_paddr;
          wdata_nxt  = i_pwdata;
          strb_nxt   = i_pstrb;
          error_nxt  = 1'b0;
          state_nxt  = APB_DONE;
          pready_nxt = 1'b1;

          // registers and position lists answer at once
          if (!look_in_range || look_region == REGION_NONE || (i_pwrite && look_read_only)) begin
            error_nxt = 1'b1;
          end else if (look_region == REGION_REG) begin
            error_nxt = i_reg_error;
            if (!i_pwrite && !i_reg_error) begin
              prdata_nxt = i_reg_rdata;
            end
          end else if (look_region == REGION_POS) begin
            if (!i_pwrite) begin
              prdata_nxt = APB_DATA_W'(i_pos_rdata);
            end
          end else if (!(i_pwrite && i_pstrb == '0)) begin
            // bank: a partial write reads the word first
            state_nxt        = (i_pwrite && i_pstrb == '1) ? APB_BANK_WRITE : APB_BANK_READ;
            pready_nxt       = 1'b0;
            merge_nxt        = i_pwrite;
            bank_nxt         = bank_of(look_table);
            req_nxt.valid    = 1'b1;
            req_nxt.write    = i_pwrite && i_pstrb == '1;
            req_nxt.table_id = look_table;
            req_nxt.addr     = look_word[TABLE_ADDR_W-1:0];
            req_nxt.wdata    = i_pwdata;
          end
          pslverr_nxt = error_nxt;
        end
      end

      APB_BANK_READ, APB_BANK_WRITE: begin
        timer_nxt = timer_r + 1'b1;
        if (rsp.ready) begin
          if (state_r == APB_BANK_READ && merge_r) begin
            state_nxt     = APB_BANK_WRITE;
            req_nxt.write = 1'b1;
            req_nxt.wdata = merged;
            timer_nxt     = '0;
          end else begin
            state_nxt     = APB_DONE;
            req_nxt.valid = 1'b0;
            pready_nxt    = 1'b1;
            if (!write_r) begin
              prdata_nxt = rsp.rdata;
            end
          end
        end else if (32'(timer_r) == BANK_TIMEOUT - 1) begin
          // the bank broke its bound: end the transfer rather than hang the bus
          state_nxt     = APB_DONE;
          req_nxt.valid = 1'b0;
          error_nxt     = 1'b1;
          pready_nxt    = 1'b1;
          pslverr_nxt   = 1'b1;
        end
      end

      // APB_DONE. The default also takes the unknown state that the synchronous
      // reset leaves before its first clock, so the decode always has a match.
      default: begin
        state_nxt = APB_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= APB_IDLE;
      region_r  <= REGION_NONE;
      write_r   <= 1'b0;
      error_r   <= 1'b0;
      addr_r    <= '0;
      wdata_r   <= '0;
      strb_r    <= '0;
      pready_r  <= 1'b0;
      prdata_r  <= '0;
      pslverr_r <= 1'b0;
      req_r     <= '0;
      bank_r    <= BANK_SDM;
      merge_r   <= 1'b0;
      timer_r   <= '0;
    end else begin
      state_r   <= state_nxt;
      region_r  <= region_nxt;
      write_r   <= write_nxt;
      error_r   <= error_nxt;
      addr_r    <= addr_nxt;
      wdata_r   <= wdata_nxt;
      strb_r    <= strb_nxt;
      pready_r  <= pready_nxt;
      prdata_r  <= prdata_nxt;
      pslverr_r <= pslverr_nxt;
      req_r     <= req_nxt;
      bank_r    <= bank_nxt;
      merge_r   <= merge_nxt;
      timer_r   <= timer_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  logic local_write;

  assign local_write = (state_r == APB_DONE) && write_r && !error_r;

  assign o_pready    = pready_r && i_rst_n;
  assign o_prdata    = prdata_r;
  assign o_pslverr   = pslverr_r;
  assign o_reg_wr    = local_write && (region_r == REGION_REG);
  assign o_pos_wr    = local_write && (region_r == REGION_POS);
  assign o_wr_offset = {addr_r[REG_OFFSET_W-1:2], 2'b00};
  assign o_wr_list   = list_sel_e'(addr_r[11:10]);
  assign o_wr_index  = addr_r[9:2];
  assign o_wr_data   = wdata_r;
  assign o_wr_strb   = strb_r;
  assign o_cfg_req   = req_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_psel_held;
    @(posedge i_clk) disable iff (!i_rst_n) (i_psel && i_penable && !o_pready) |=> i_psel;
  endproperty
  a_psel_held :
  assert property (p_psel_held)
  else $error("cdm_ctrl_apb: PSEL dropped before PREADY");

  property p_access_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (i_psel && i_penable && !o_pready) |=> ($stable(
        i_paddr
    ) && $stable(
        i_pwrite
    ) && $stable(
        i_penable
    ) && (!i_pwrite || ($stable(
        i_pwdata
    ) && $stable(
        i_pstrb
    ))));
  endproperty
  a_access_stable :
  assert property (p_access_stable)
  else $error("cdm_ctrl_apb: address, control or data changed while waiting");

  property p_setup_then_access;
    @(posedge i_clk) disable iff (!i_rst_n) (i_psel && !i_penable) |=> (i_psel && i_penable);
  endproperty
  a_setup_then_access :
  assert property (p_setup_then_access)
  else $error("cdm_ctrl_apb: setup cycle not followed by an access cycle");

  property p_setup_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (i_psel && !i_penable) |=> ($stable(
        i_paddr
    ) && $stable(
        i_pwrite
    ) && (!i_pwrite || ($stable(
        i_pwdata
    ) && $stable(
        i_pstrb
    ))));
  endproperty
  a_setup_stable :
  assert property (p_setup_stable)
  else $error("cdm_ctrl_apb: address, control or data changed after the setup cycle");

  property p_ready_in_access;
    @(posedge i_clk) disable iff (!i_rst_n) o_pready |-> (i_psel && i_penable);
  endproperty
  a_ready_in_access :
  assert property (p_ready_in_access)
  else $error("cdm_ctrl_apb: PREADY outside an access cycle");

  property p_request_held;
    @(posedge i_clk) disable iff (!i_rst_n)
      (o_cfg_req.valid && !rsp.ready && (timer_r != BANK_TIMER_W'(BANK_TIMEOUT - 1))) |=>
        (o_cfg_req.valid && $stable(
        o_cfg_req
    ));
  endproperty
  a_request_held :
  assert property (p_request_held)
  else $error("cdm_ctrl_apb: bank request changed before ready");

  property p_bank_bound;
    @(posedge i_clk) disable iff (!i_rst_n) o_cfg_req.valid |-> (32'(timer_r) <= BANK_WAIT_MAX);
  endproperty
  a_bank_bound :
  assert property (p_bank_bound)
  else $error("cdm_ctrl_apb: bank gave no ready within %0d clocks", BANK_WAIT_MAX);

  property p_error_clean;
    @(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> (o_pready && o_prdata == '0);
  endproperty
  a_error_clean :
  assert property (p_error_clean)
  else $error("cdm_ctrl_apb: PSLVERR with data or without PREADY");
`endif

endmodule
