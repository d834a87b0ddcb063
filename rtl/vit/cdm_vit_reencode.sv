// =============================================================================
// cdm_vit_reencode.sv : re-encoder and channel bit error count
// =============================================================================

module cdm_vit_reencode
  import cdm_pkg::*;
  import cdm_vit_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_flush,
    input  logic                       i_bit_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  bit_beat_t                  i_bit,
    // verilator lint_on UNUSEDSIGNAL
    input  logic          [STEP_W-1:0] i_bit_step,
    input  logic                       i_bit_warmup,
    output logic                       o_received_rd,
    output logic          [STEP_W-1:0] o_received_addr,
    input  vit_received_t              i_received,
    input  logic          [       4:0] i_ber_window_log2,
    output vit_status_t                o_status
);

  // ---------------------------------------------------------------------------
  // Encoder
  // ---------------------------------------------------------------------------
  // The first six bits of a run follow encoder states from before the run, so
  // they are encoded but not compared.
  logic [STATE_W-1:0] encoder_r;
  logic [STATE_W-1:0] encoder_state;
  logic [        1:0] code_r;
  logic               compare_r;
  logic               x_valid_r;
  logic               y_valid_r;
  logic               y_error_r;

  assign encoder_state   = i_bit.restart ? '0 : encoder_r;
  assign o_received_rd   = i_bit_valid;
  assign o_received_addr = i_bit_step;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      encoder_r <= '0;
      x_valid_r <= 1'b0;
      y_valid_r <= 1'b0;
      compare_r <= 1'b0;
    end else begin
      x_valid_r <= i_bit_valid;
      y_valid_r <= x_valid_r && compare_r && !i_received.erase_y;
      if (i_bit_valid) begin
        encoder_r <= {i_bit.bit_value, encoder_state[STATE_W-1:1]};
        compare_r <= !i_bit_warmup;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_bit_valid) begin
      code_r <= branch_code(encoder_state, i_bit.bit_value);
    end
  end

  always_ff @(posedge i_clk) begin
    if (x_valid_r) begin
      y_error_r <= (code_r[0] != i_received.hard_y);
    end
  end

  // ---------------------------------------------------------------------------
  // Window counters
  // ---------------------------------------------------------------------------
  // X is compared one clock after the received pair is read and Y one clock
  // later, so every window holds exactly 2^n compared bits.
  logic               compare_valid;
  logic               compare_error;
  logic [COUNT_W-1:0] bits_r;
  logic [COUNT_W-1:0] errors_r;
  logic [COUNT_W-1:0] window_last_r;
  logic               window_end;

  assign compare_valid = (x_valid_r && compare_r && !i_received.erase_x) || y_valid_r;
  assign compare_error = y_valid_r ? y_error_r : (code_r[1] != i_received.hard_x);
  assign window_end    = compare_valid && (bits_r >= window_last_r);

  // Window length is registered to keep the decrement out of the count path
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_last_r <= '0;
    end else begin
      window_last_r <= (COUNT_W'(1) << i_ber_window_log2) - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      bits_r                <= '0;
      errors_r              <= '0;
      o_status.ber_bits     <= '0;
      o_status.ber_errors   <= '0;
      o_status.ber_done     <= 1'b0;
      o_status.total_bits   <= '0;
      o_status.total_errors <= '0;
    end else begin
      o_status.ber_done <= 1'b0;

      // running totals wrap freely, the statistics window takes differences
      if (compare_valid) begin
        o_status.total_bits   <= o_status.total_bits + 1'b1;
        o_status.total_errors <= o_status.total_errors + COUNT_W'(compare_error);
      end

      if (window_end) begin
        bits_r              <= '0;
        errors_r            <= '0;
        o_status.ber_bits   <= bits_r + 1'b1;
        o_status.ber_errors <= errors_r + COUNT_W'(compare_error);
        o_status.ber_done   <= 1'b1;
      end else if (compare_valid) begin
        bits_r   <= bits_r + 1'b1;
        errors_r <= errors_r + COUNT_W'(compare_error);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_compare_order;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      !((x_valid_r && compare_r && !i_received.erase_x) && y_valid_r);
  endproperty
  a_compare_order :
  assert property (p_compare_order)
  else $error("cdm_vit_reencode: two comparisons in one clock");
`endif

endmodule
