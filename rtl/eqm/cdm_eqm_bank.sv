// =============================================================================
// cdm_eqm_bank.sv : table bank answer for one bus window
// =============================================================================

module cdm_eqm_bank
  import cdm_pkg::*;
#(
    parameter table_e        TABLE = TABLE_CAPTURE,
    parameter logic   [31:0] EMPTY = '0
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    input  logic            i_flush,
    // verilator lint_off UNUSEDSIGNAL
    // The write data is ignored.
    input  cfg_req_t        i_cfg_req,
    // verilator lint_on UNUSEDSIGNAL
    input  logic            i_hold,
    input  logic            i_in_range,
    output logic            o_read,
    input  logic            i_data_valid,
    input  logic     [31:0] i_data,
    output cfg_rsp_t        o_cfg_rsp
);

  // ---------------------------------------------------------------------------
  // Grant and answer
  // ---------------------------------------------------------------------------
  // Writes and reads past the window are answered on the clock after the
  // grant. A read in the window waits for its data from the owner.
  logic        busy_r;
  logic        answer_r;
  logic [31:0] rdata_r;
  logic        mine;
  logic        grant;

  assign mine   = i_cfg_req.valid && i_cfg_req.table_id == TABLE;
  assign grant  = mine && !busy_r && !i_hold;
  assign o_read = grant && !i_cfg_req.write && i_in_range;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      busy_r   <= 1'b0;
      answer_r <= 1'b0;
      rdata_r  <= '0;
    end else begin
      answer_r <= 1'b0;
      if (grant) begin
        busy_r <= 1'b1;
        if (i_cfg_req.write || !i_in_range) begin
          answer_r <= 1'b1;
          rdata_r  <= i_cfg_req.write ? '0 : EMPTY;
        end
      end
      if (i_data_valid) begin
        answer_r <= 1'b1;
        rdata_r  <= i_data;
      end
      if (answer_r) begin
        busy_r <= 1'b0;
      end
    end
  end

  assign o_cfg_rsp.ready = answer_r;
  assign o_cfg_rsp.rdata = answer_r ? rdata_r : '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_bus_answer;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      mine && !busy_r |-> ##[1:BANK_WAIT_MAX] answer_r;
  endproperty
  a_bus_answer :
  assert property (p_bus_answer)
  else $error("cdm_eqm_bank: bus request not answered within BANK_WAIT_MAX clocks");

  property p_ready_to_held_request;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) answer_r |-> mine;
  endproperty
  a_ready_to_held_request :
  assert property (p_ready_to_held_request)
  else $error("cdm_eqm_bank: ready without a held request");

  property p_data_requested;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_data_valid |-> busy_r && !answer_r;
  endproperty
  a_data_requested :
  assert property (p_data_requested)
  else $error("cdm_eqm_bank: data without an open read");
`endif

endmodule
