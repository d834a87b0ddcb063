// =============================================================================
// cdm_eqm_capture.sv : capture buffer and its bank
// =============================================================================

module cdm_eqm_capture
  import cdm_pkg::*;
  import cdm_eqm_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_flush,
    input  logic                       i_z_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Y and the descriptor fields are not captured.
    input  meas_beat_t                 i_beat,
    // verilator lint_on UNUSEDSIGNAL
    input  cplx_t                      i_z,
    input  logic                       i_ir_valid,
    input  ir_beat_t                   i_ir,
    input  logic                       i_start,
    input  logic       [          1:0] i_kind,
    input  logic       [          7:0] i_stride,
    input  logic       [CARRIER_W-1:0] i_start_index,
    // verilator lint_off UNUSEDSIGNAL
    input  cfg_req_t                   i_cfg_req,
    // verilator lint_on UNUSEDSIGNAL
    output cfg_rsp_t                   o_cfg_rsp,
    output logic                       o_busy,
    output logic                       o_pulse
);

  localparam int unsigned INDEX_W = CARRIER_W + 1;
  localparam int unsigned POINTER_W = CAPTURE_ADDR_W + 1;

  // ---------------------------------------------------------------------------
  // Source selection
  // ---------------------------------------------------------------------------
  capture_kind_e               kind_r;
  logic          [        7:0] stride_r;
  logic                        source_valid;
  logic                        source_first;
  logic                        source_last;
  logic          [INDEX_W-1:0] source_index;
  logic                        source_keep;
  cplx_t                       source_data;

  always_comb begin
    source_valid = i_z_valid;
    source_first = i_beat.first;
    source_last  = i_beat.last;
    source_index = INDEX_W'(i_beat.carrier);
    source_keep  = 1'b1;
    source_data  = i_beat.h;
    case (kind_r)
      CAPTURE_CELLS: begin
        source_keep = i_beat.cell_type == CELL_DATA;
        source_data = i_z;
      end
      CAPTURE_IMPULSE: begin
        source_valid = i_ir_valid;
        source_first = i_ir.first;
        source_last  = i_ir.last;
        source_index = INDEX_W'(i_ir.tap);
        source_data  = i_ir.data;
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Capture control
  // ---------------------------------------------------------------------------
  capture_state_e                      state_r;
  logic           [       INDEX_W-1:0] next_r;
  logic           [     POINTER_W-1:0] pointer_r;
  logic                                write_r;
  logic           [CAPTURE_ADDR_W-1:0] write_addr_r;
  cplx_t                               write_data_r;
  logic                                take;
  logic                                pick;
  logic                                fill_write;
  logic                                full;
  logic                                bus_read;

  assign full = pointer_r[CAPTURE_ADDR_W];
  assign take = source_valid && (state_r == CAPTURE_RUN || (state_r == CAPTURE_ARMED && source_first));
  assign pick = take && source_index == next_r;
  assign fill_write = state_r == CAPTURE_FILL && !full && !write_r && !bus_read;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r   <= CAPTURE_IDLE;
      kind_r    <= CAPTURE_CELLS;
      stride_r  <= 8'd1;
      next_r    <= '0;
      pointer_r <= '0;
      write_r   <= 1'b0;
      o_pulse   <= 1'b0;
    end else begin
      write_r <= pick && source_keep && !full;
      o_pulse <= 1'b0;
      case (state_r)
        CAPTURE_IDLE: begin
          if (i_start) begin
            state_r   <= CAPTURE_ARMED;
            kind_r    <= capture_kind_e'(i_kind);
            stride_r  <= i_stride;
            next_r    <= INDEX_W'(i_start_index);
            pointer_r <= '0;
          end
        end
        CAPTURE_ARMED, CAPTURE_RUN: begin
          if (take) begin
            state_r <= source_last ? CAPTURE_FILL : CAPTURE_RUN;
          end
        end
        default: begin
          if (full) begin
            state_r <= CAPTURE_IDLE;
            o_pulse <= 1'b1;
          end
        end
      endcase
      if (pick) begin
        next_r <= next_r + INDEX_W'(stride_r);
      end
      if ((pick && source_keep && !full) || fill_write) begin
        pointer_r <= pointer_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    write_addr_r <= pointer_r[CAPTURE_ADDR_W-1:0];
    write_data_r <= source_data;
  end

  assign o_busy = state_r != CAPTURE_IDLE;

  // ---------------------------------------------------------------------------
  // Buffer: stream writes, then bus reads, then the fill
  // ---------------------------------------------------------------------------
  logic                      bus_read_r;
  logic                      ram_en;
  logic                      ram_we;
  logic [CAPTURE_ADDR_W-1:0] ram_addr;
  logic [              31:0] ram_wdata;
  logic [              31:0] ram_rdata;

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = pointer_r[CAPTURE_ADDR_W-1:0];
    ram_wdata = '0;
    if (write_r) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = write_addr_r;
      ram_wdata = write_data_r;
    end else if (bus_read) begin
      ram_en   = 1'b1;
      ram_addr = CAPTURE_ADDR_W'(i_cfg_req.addr);
    end else if (fill_write) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
    end
  end

  cdm_ram_sp #(
      .DEPTH(CAPTURE_WORDS),
      .WIDTH(32)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      bus_read_r <= 1'b0;
    end else begin
      bus_read_r <= bus_read;
    end
  end

  cdm_eqm_bank #(
      .TABLE(TABLE_CAPTURE),
      .EMPTY('0)
  ) u_bank (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_cfg_req   (i_cfg_req),
      .i_hold      (write_r),
      .i_in_range  (i_cfg_req.addr < TABLE_ADDR_W'(CAPTURE_WORDS)),
      .o_read      (bus_read),
      .i_data_valid(bus_read_r),
      .i_data      (ram_rdata),
      .o_cfg_rsp   (o_cfg_rsp)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_write_spacing;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) write_r |=> !write_r;
  endproperty
  a_write_spacing :
  assert property (p_write_spacing)
  else $error("cdm_eqm_capture: stream writes on consecutive clocks");

  property p_stride_legal;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) o_busy |-> stride_r != '0;
  endproperty
  a_stride_legal :
  assert property (p_stride_legal)
  else $error("cdm_eqm_capture: capture with stride 0");
`endif

endmodule
