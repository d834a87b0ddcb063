// =============================================================================
// cdm_vit_traceback.sv : sliding traceback and bit output
// =============================================================================

module cdm_vit_traceback
  import cdm_pkg::*;
  import cdm_vit_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_flush,
    input  logic                            i_start,
    input  logic      [SURVIVOR_ADDR_W-1:0] i_start_addr,
    input  logic      [         STEP_W-1:0] i_start_step,
    input  logic                            i_run_first,
    output logic                            o_rd_en,
    output logic      [SURVIVOR_ADDR_W-1:0] o_rd_addr,
    input  logic      [         STATES-1:0] i_rd_data,
    output logic                            o_bit_valid,
    output bit_beat_t                       o_bit,
    output logic      [         STEP_W-1:0] o_bit_step,
    output logic                            o_bit_warmup
);

  localparam int unsigned GAP_W = $clog2(STEP_CLOCKS);
  localparam int unsigned WARMUP_BITS = STATE_W;

  // ---------------------------------------------------------------------------
  // Trace
  // ---------------------------------------------------------------------------
  // Each trace starts from state 0 at the newest step, passes MERGE_DEPTH steps
  // and then decodes the DECODE_LENGTH oldest steps of its window.
  logic                       active_r;
  logic [  TRACE_INDEX_W-1:0] issue_r;
  logic [SURVIVOR_ADDR_W-1:0] addr_r;
  logic                       data_valid_r;
  logic [  TRACE_INDEX_W-1:0] data_index_r;
  logic [        STATE_W-1:0] state_r;
  logic                       write_buffer_r;

  logic [  DECODE_LENGTH-1:0] buffer_r       [2];
  logic [                1:0] full_r;
  logic [         STEP_W-1:0] base_step_r    [2];
  logic                       run_first_r    [2];

  assign o_rd_en   = active_r;
  assign o_rd_addr = addr_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      active_r     <= 1'b0;
      issue_r      <= '0;
      addr_r       <= '0;
      data_valid_r <= 1'b0;
      data_index_r <= '0;
    end else begin
      data_valid_r <= active_r;
      data_index_r <= issue_r;
      if (i_start) begin
        active_r <= 1'b1;
        issue_r  <= '0;
        addr_r   <= i_start_addr;
      end else if (active_r) begin
        addr_r  <= addr_r - 1'b1;
        issue_r <= issue_r + 1'b1;
        if (32'(issue_r) == TRACE_LENGTH - 1) begin
          active_r <= 1'b0;
        end
      end
    end
  end

  // The decoded bit of a step is the newest input bit of its state
  logic                      decode_write;
  logic [DECODE_INDEX_W-1:0] decode_index;
  logic                      trace_done;

  assign decode_write = data_valid_r && (32'(data_index_r) >= MERGE_DEPTH);
  assign decode_index = DECODE_INDEX_W'(TRACE_LENGTH - 1 - 32'(data_index_r));
  assign trace_done   = data_valid_r && (32'(data_index_r) == TRACE_LENGTH - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      state_r <= '0;
    end else if (i_start) begin
      state_r <= '0;
    end else if (data_valid_r) begin
      state_r <= {state_r[STATE_W-2:0], i_rd_data[state_r]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (decode_write) begin
      buffer_r[write_buffer_r][decode_index] <= state_r[STATE_W-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      base_step_r[write_buffer_r] <= i_start_step - STEP_W'(TRACE_LENGTH - 1);
      run_first_r[write_buffer_r] <= i_run_first;
    end
  end

  // ---------------------------------------------------------------------------
  // Output, one bit per STEP_CLOCKS
  // ---------------------------------------------------------------------------
  logic                      read_buffer_r;
  logic [DECODE_INDEX_W-1:0] read_index_r;
  logic [         GAP_W-1:0] gap_r;
  logic                      emit;

  assign emit = full_r[read_buffer_r] && (gap_r == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      full_r         <= '0;
      write_buffer_r <= 1'b0;
      read_buffer_r  <= 1'b0;
      read_index_r   <= '0;
      gap_r          <= '0;
    end else begin
      if (trace_done) begin
        full_r[write_buffer_r] <= 1'b1;
        write_buffer_r         <= !write_buffer_r;
      end
      if (emit) begin
        gap_r        <= GAP_W'(STEP_CLOCKS - 1);
        read_index_r <= read_index_r + 1'b1;
        if (32'(read_index_r) == DECODE_LENGTH - 1) begin
          full_r[read_buffer_r] <= 1'b0;
          read_buffer_r         <= !read_buffer_r;
        end
      end else if (gap_r != '0) begin
        gap_r <= gap_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      o_bit_valid <= 1'b0;
    end else begin
      o_bit_valid <= emit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      o_bit.bit_value  <= buffer_r[read_buffer_r][read_index_r];
      o_bit.restart    <= run_first_r[read_buffer_r] && (read_index_r == '0);
      o_bit.near_erase <= 1'b0;
      o_bit_warmup     <= run_first_r[read_buffer_r] && (32'(read_index_r) < WARMUP_BITS);
      o_bit_step       <= base_step_r[read_buffer_r] + STEP_W'(read_index_r);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_no_overlap;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_start |-> !active_r;
  endproperty
  a_no_overlap :
  assert property (p_no_overlap)
  else $error("cdm_vit_traceback: trace started while one runs");

  property p_buffer_free;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_start |-> !full_r[write_buffer_r];
  endproperty
  a_buffer_free :
  assert property (p_buffer_free)
  else $error("cdm_vit_traceback: output buffer still draining");

  property p_bit_spacing;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) o_bit_valid |=> !o_bit_valid [* 3];
  endproperty
  a_bit_spacing :
  assert property (p_bit_spacing)
  else $error("cdm_vit_traceback: bits closer than four clocks");
`endif

endmodule
