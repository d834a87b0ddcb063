// =============================================================================
// cdm_ctrl_pos.sv : continual-pilot and TPS position lists
// =============================================================================

module cdm_ctrl_pos
  import cdm_pkg::*;
  import cdm_ctrl_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB lookup and write
    input  list_sel_e                   i_look_list,
    input  logic      [POS_INDEX_W-1:0] i_look_index,
    output logic      [  CARRIER_W-1:0] o_look_rdata,
    input  logic                        i_wr,
    input  list_sel_e                   i_wr_list,
    input  logic      [POS_INDEX_W-1:0] i_wr_index,
    input  logic      [ APB_DATA_W-1:0] i_wr_data,
    input  logic      [ APB_STRB_W-1:0] i_wr_strb,

    // unit read ports, data one clock after the request
    input  pos_rd_req_t  i_pos_req [POS_PORTS],
    output pos_rd_data_t o_pos_data[POS_PORTS]
);

  // ---------------------------------------------------------------------------
  // List layout in the flat array
  // ---------------------------------------------------------------------------
  localparam int unsigned LIST_BASE[4] = '{
      POS_BASE_CP_2K,
      POS_BASE_CP_8K,
      POS_BASE_TPS_2K,
      POS_BASE_TPS_8K
  };
  localparam int unsigned LIST_COUNT[4] = '{CP_COUNT_2K, CP_COUNT_8K, TPS_COUNT_2K, TPS_COUNT_8K};

  function automatic list_sel_e port_list(input pos_list_e list, input mode_e mode);
    port_list = list_sel_e'({list == LIST_TPS, mode == MODE_8K});
  endfunction

  // Every entry compares its own constant list and index, so the read needs
  // no adder and no index can leave the array. Past the list reads 0. At most
  // one entry matches, so the entries are ORed rather than chained by priority.
  function automatic logic [CARRIER_W-1:0] read_entry(
      input logic [CARRIER_W-1:0] entries[POS_TOTAL], input list_sel_e list,
      input logic [POS_INDEX_W-1:0] index);
    read_entry = '0;
    for (int sel = 0; sel < 4; sel++) begin
      for (int entry = 0; entry < LIST_COUNT[sel]; entry++) begin
        read_entry = read_entry | (entries[LIST_BASE[sel]+entry] &
            {CARRIER_W{list == list_sel_e'(sel) && index == POS_INDEX_W'(entry)}});
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  logic [CARRIER_W-1:0] pos_r[POS_TOTAL];
  logic [CARRIER_W-1:0] wr_mask;

  assign wr_mask = {{(CARRIER_W - 8) {i_wr_strb[1]}}, {8{i_wr_strb[0]}}};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int entry = 0; entry < POS_TOTAL; entry++) begin
        pos_r[entry] <= '0;
      end
    end else if (i_wr) begin
      for (int sel = 0; sel < 4; sel++) begin
        for (int entry = 0; entry < LIST_COUNT[sel]; entry++) begin
          if (i_wr_list == list_sel_e'(sel) && i_wr_index == POS_INDEX_W'(entry)) begin
            pos_r[LIST_BASE[sel]+entry] <= (pos_r[LIST_BASE[sel]+entry] & ~wr_mask) |
                                           (i_wr_data[CARRIER_W-1:0] & wr_mask);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // APB read
  // ---------------------------------------------------------------------------
  assign o_look_rdata = read_entry(pos_r, i_look_list, i_look_index);

  // ---------------------------------------------------------------------------
  // Unit read ports
  // ---------------------------------------------------------------------------
  logic [CARRIER_W-1:0] port_data_r[POS_PORTS];

  for (genvar port = 0; port < POS_PORTS; port++) begin : g_port
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        port_data_r[port] <= '0;
      end else begin
        port_data_r[port] <= read_entry(
            pos_r, port_list(i_pos_req[port].list, i_pos_req[port].mode), i_pos_req[port].index);
      end
    end

    assign o_pos_data[port] = port_data_r[port];
  end

  logic unused_wdata;

  assign unused_wdata = ^{i_wr_data[APB_DATA_W-1:CARRIER_W], i_wr_strb[APB_STRB_W-1:2]};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_write_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_wr |-> (32'(i_wr_index) < LIST_COUNT[i_wr_list]);
  endproperty
  a_write_in_range :
  assert property (p_write_in_range)
  else $error("cdm_ctrl_pos: write past the end of a list");
`endif

endmodule
