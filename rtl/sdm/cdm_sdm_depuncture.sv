// =============================================================================
// cdm_sdm_depuncture.sv : block buffer reader and depuncturer
// =============================================================================

module cdm_sdm_depuncture
  import cdm_pkg::*;
  import cdm_sdm_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_flush,
    input  logic                         i_block_we,
    input  logic                         i_block_bank,
    input  logic       [PERM_DATA_W-1:0] i_block_addr,
    input  sdm_soft_t                    i_block_wdata,
    input  logic                         i_block_done,
    input  sdm_block_t                   i_block_info,
    output logic       [            1:0] o_bank_full,
    output logic                         o_pair_valid,
    input  logic                         i_pair_ready,
    output pair_beat_t                   o_pair
);

  localparam int unsigned BUFFER_DEPTH = 2 * BLOCK_BITS_MAX;
  localparam int unsigned BUFFER_ADDR_W = $clog2(BUFFER_DEPTH);
  localparam int unsigned PAIR_DEPTH = 4;
  localparam int unsigned PAIR_COUNT_W = $clog2(PAIR_DEPTH + 1);

  // ---------------------------------------------------------------------------
  // Block buffer
  // ---------------------------------------------------------------------------
  logic       [              1:0] full_r;
  sdm_block_t                     info_r       [2];
  logic                           read_bank_r;
  logic       [  PERM_DATA_W-1:0] read_pos_r;
  logic       [  PERM_DATA_W-1:0] read_end;
  logic                           read_go;
  logic       [BUFFER_ADDR_W-1:0] write_addr;
  logic       [BUFFER_ADDR_W-1:0] read_addr;
  sdm_soft_t                      read_data;
  logic       [ PAIR_COUNT_W-1:0] pair_count;
  logic                           pair_full;
  logic                           soft_valid_r;
  logic                           soft_first_r;
  // The reader needs only the rate and the break flag of a block
  // verilator lint_off UNUSEDSIGNAL
  sdm_block_t                     soft_info_r;
  // verilator lint_on UNUSEDSIGNAL

  assign write_addr = i_block_bank ? BUFFER_ADDR_W'(BLOCK_BITS_MAX + 32'(i_block_addr))
                                   : BUFFER_ADDR_W'(i_block_addr);
  assign read_addr  = read_bank_r ? BUFFER_ADDR_W'(BLOCK_BITS_MAX + 32'(read_pos_r))
                                  : BUFFER_ADDR_W'(read_pos_r);

  cdm_ram_1r1w #(
      .DEPTH(BUFFER_DEPTH),
      .WIDTH($bits(sdm_soft_t))
  ) u_buffer (
      .i_clk  (i_clk),
      .i_we   (i_block_we && i_rst_n),
      .i_waddr(write_addr),
      .i_wdata(i_block_wdata),
      .i_re   (read_go && i_rst_n),
      .i_raddr(read_addr),
      .o_rdata(read_data)
  );

  // A soft read may make at most one pair, so reading stops while the pair
  // queue could not take the pair of the soft already in flight.
  assign read_end = PERM_DATA_W'(BLOCK_CELLS * 32'(bits_per_cell(
      info_r[read_bank_r].constellation
  )) - 1);
  assign read_go = full_r[read_bank_r] && (32'(pair_count) + 32'(soft_valid_r) + 1 <= PAIR_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      full_r      <= '0;
      read_bank_r <= 1'b0;
      read_pos_r  <= '0;
    end else begin
      if (i_block_done) begin
        full_r[i_block_bank] <= 1'b1;
      end
      if (read_go) begin
        if (read_pos_r == read_end) begin
          read_pos_r          <= '0;
          read_bank_r         <= !read_bank_r;
          full_r[read_bank_r] <= 1'b0;
        end else begin
          read_pos_r <= read_pos_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_block_done) begin
      info_r[i_block_bank] <= i_block_info;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      soft_valid_r <= 1'b0;
    end else begin
      soft_valid_r <= read_go;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_go) begin
      soft_first_r <= (read_pos_r == '0) && info_r[read_bank_r].symbol_first;
      soft_info_r  <= info_r[read_bank_r];
    end
  end

  // ---------------------------------------------------------------------------
  // Depuncturer
  // ---------------------------------------------------------------------------
  // The pattern restarts with every symbol, which holds a whole number of
  // puncturing periods in every mode and rate.
  logic       [           2:0] step_r;
  logic                        want_y_r;
  soft_t                       held_x_r;
  logic                        held_x_erase_r;
  logic                        restart_pending_r;
  logic       [           2:0] step;
  logic                        want_y;
  logic                        restart_pending;
  logic       [PUNCTURE_W-1:0] row_x;
  logic       [PUNCTURE_W-1:0] row_y;
  logic       [           2:0] period;
  logic                        step_has_x;
  logic                        step_has_y;
  logic                        pair_push;
  pair_beat_t                  pair_data;
  logic                        step_advance;
  logic                        take_as_x;

  assign row_x           = puncture_x(soft_info_r.rate);
  assign row_y           = puncture_y(soft_info_r.rate);
  assign period          = puncture_period(soft_info_r.rate);
  assign step            = soft_first_r ? '0 : step_r;
  assign want_y          = soft_first_r ? 1'b0 : want_y_r;
  assign restart_pending = soft_first_r ? soft_info_r.seq_break : restart_pending_r;
  assign step_has_x      = row_x[step];
  assign step_has_y      = row_y[step];

  always_comb begin
    take_as_x    = soft_valid_r && !want_y && step_has_x;
    pair_push    = 1'b0;
    step_advance = 1'b0;
    pair_data    = '0;

    pair_data.restart = restart_pending;
    if (soft_valid_r) begin
      if (take_as_x) begin
        // X now, and the pair goes out at once when Y is punctured
        if (!step_has_y) begin
          pair_push         = 1'b1;
          step_advance      = 1'b1;
          pair_data.soft_x  = read_data.value;
          pair_data.erase_x = read_data.erase;
          pair_data.soft_y  = '0;
          pair_data.erase_y = 1'b1;
        end
      end else begin
        pair_push         = 1'b1;
        step_advance      = 1'b1;
        pair_data.soft_y  = read_data.value;
        pair_data.erase_y = read_data.erase;
        if (want_y) begin
          pair_data.soft_x  = held_x_r;
          pair_data.erase_x = held_x_erase_r;
        end else begin
          pair_data.soft_x  = '0;
          pair_data.erase_x = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      step_r            <= '0;
      want_y_r          <= 1'b0;
      restart_pending_r <= 1'b0;
    end else if (soft_valid_r) begin
      restart_pending_r <= restart_pending && !pair_push;
      if (take_as_x && step_has_y) begin
        step_r   <= step;
        want_y_r <= 1'b1;
      end else if (step_advance) begin
        want_y_r <= 1'b0;
        step_r   <= (step == period - 1'b1) ? '0 : step + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_as_x) begin
      held_x_r       <= read_data.value;
      held_x_erase_r <= read_data.erase;
    end
  end

  // ---------------------------------------------------------------------------
  // Pair queue
  // ---------------------------------------------------------------------------
  logic pair_empty;

  cdm_fifo #(
      .WIDTH($bits(pair_beat_t)),
      .DEPTH(PAIR_DEPTH)
  ) u_pairs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (pair_push),
      .i_wdata(pair_data),
      .o_full (pair_full),
      .i_pop  (o_pair_valid && i_pair_ready),
      .o_rdata(o_pair),
      .o_empty(pair_empty),
      .o_count(pair_count)
  );

  assign o_pair_valid = !pair_empty;
  assign o_bank_full  = full_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_pair_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) pair_push |-> !pair_full;
  endproperty
  a_pair_no_overflow :
  assert property (p_pair_no_overflow)
  else $error("cdm_sdm_depuncture: pair queue overflow");

  property p_done_into_free;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_block_done |-> !full_r[i_block_bank];
  endproperty
  a_done_into_free :
  assert property (p_done_into_free)
  else $error("cdm_sdm_depuncture: block completed into a full bank");

  // Every step of every pattern sends at least one bit
  property p_symbol_on_period;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (soft_valid_r && soft_first_r) |-> (step_r == '0 && !want_y_r);
  endproperty
  a_symbol_on_period :
  assert property (p_symbol_on_period)
  else $error("cdm_sdm_depuncture: symbol ended inside a puncturing period");

  property p_pair_stable;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (o_pair_valid && !i_pair_ready) |=> (o_pair_valid && $stable(
        o_pair
    ));
  endproperty
  a_pair_stable :
  assert property (p_pair_stable)
  else $error("cdm_sdm_depuncture: pair changed while waiting");
`endif

endmodule
