// =============================================================================
// cdm_chest_coef.sv : interpolator coefficient bank and its bus port
// =============================================================================

module cdm_chest_coef
  import cdm_pkg::*;
  import cdm_chest_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_flush,
    input  logic                         i_tap_read,
    input  logic     [INTERP_ADDR_W-1:0] i_tap_addr,
    output logic     [             31:0] o_tap_data,
    input  logic                         i_centre_req,
    input  logic     [        SET_W-1:0] i_centre_set,
    output logic                         o_centre_valid,
    output logic     [     CENTRE_W-1:0] o_centre,
    input  cfg_req_t                     i_cfg_req,
    output cfg_rsp_t                     o_cfg_rsp
);

  localparam logic [SET_WORDS_LOG2-1:0] CENTRE_WORD = '1;

  // ---------------------------------------------------------------------------
  // Port arbitration
  // ---------------------------------------------------------------------------
  // Tap reads win, then the centre word, then the bus. Tap reads take at most
  // every second clock, so a bus request waits two clocks at most.
  logic                     centre_pending_r;
  logic [        SET_W-1:0] centre_set_r;
  logic                     centre_read_r;
  logic                     bus_mine;
  logic                     bus_in_range;
  logic                     bus_grant;
  logic                     centre_grant;
  logic                     rsp_ready_r;
  logic                     rsp_read_r;
  logic                     ram_en;
  logic                     ram_we;
  logic [INTERP_ADDR_W-1:0] ram_addr;
  logic [             31:0] ram_rdata;

  assign bus_mine     = i_cfg_req.valid && (i_cfg_req.table_id == TABLE_INTERP);
  assign bus_in_range = i_cfg_req.addr < TABLE_ADDR_W'(INTERP_WORDS);
  assign centre_grant = !i_tap_read && centre_pending_r;
  assign bus_grant    = !i_tap_read && !centre_pending_r && bus_mine && !rsp_ready_r;

  always_comb begin
    ram_en   = 1'b0;
    ram_we   = 1'b0;
    ram_addr = i_tap_addr;
    if (i_tap_read) begin
      ram_en = 1'b1;
    end else if (centre_pending_r) begin
      ram_en   = 1'b1;
      ram_addr = {centre_set_r, CENTRE_WORD};
    end else if (bus_grant) begin
      ram_en   = bus_in_range;
      ram_we   = i_cfg_req.write;
      ram_addr = INTERP_ADDR_W'(i_cfg_req.addr);
    end
  end

  cdm_ram_sp #(
      .DEPTH (INTERP_WORDS),
      .WIDTH (32),
      .ADDR_W(INTERP_ADDR_W)
  ) u_coef_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(i_cfg_req.wdata),
      .o_rdata(ram_rdata)
  );

  // ---------------------------------------------------------------------------
  // Centre word and bus answer
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      centre_pending_r <= 1'b0;
      centre_set_r     <= '0;
      centre_read_r    <= 1'b0;
      rsp_ready_r      <= 1'b0;
      rsp_read_r       <= 1'b0;
    end else begin
      centre_read_r <= centre_grant;
      if (i_centre_req) begin
        centre_pending_r <= 1'b1;
        centre_set_r     <= i_centre_set;
      end else if (centre_grant) begin
        centre_pending_r <= 1'b0;
      end
      rsp_ready_r <= bus_grant;
      rsp_read_r  <= bus_grant && !i_cfg_req.write && bus_in_range;
    end
  end

  assign o_tap_data      = ram_rdata;
  assign o_centre_valid  = centre_read_r;
  assign o_centre        = ram_rdata[CENTRE_W-1:0];
  assign o_cfg_rsp.ready = rsp_ready_r;
  assign o_cfg_rsp.rdata = rsp_read_r ? ram_rdata : '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_bus_answer;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      bus_mine && !rsp_ready_r |-> ##[1:BANK_WAIT_MAX] rsp_ready_r;
  endproperty
  a_bus_answer :
  assert property (p_bus_answer)
  else $error("cdm_chest_coef: bus request not answered within BANK_WAIT_MAX clocks");

  property p_bus_held;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      bus_mine && !rsp_ready_r |=> i_cfg_req.valid && $stable(
        i_cfg_req.addr
    ) && $stable(
        i_cfg_req.write
    ) && $stable(
        i_cfg_req.wdata
    );
  endproperty
  a_bus_held :
  assert property (p_bus_held)
  else $error("cdm_chest_coef: bus request changed before ready");

  property p_ready_to_held_request;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) rsp_ready_r |-> bus_mine;
  endproperty
  a_ready_to_held_request :
  assert property (p_ready_to_held_request)
  else $error("cdm_chest_coef: ready without a held request");

  property p_centre_once;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_centre_req |-> !centre_pending_r;
  endproperty
  a_centre_once :
  assert property (p_centre_once)
  else $error("cdm_chest_coef: centre request while one is pending");
`endif

endmodule
