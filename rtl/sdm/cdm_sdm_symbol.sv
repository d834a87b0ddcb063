// =============================================================================
// cdm_sdm_symbol.sv : single-buffer symbol deinterleaver
// =============================================================================

module cdm_sdm_symbol
  import cdm_pkg::*;
  import cdm_sdm_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_flush,
    input  logic                        i_eq_valid,
    input  eq_beat_t                    i_eq,
    input  desc_t                       i_eq_desc,
    output logic                        o_hq_rd,
    output mode_e                       o_hq_mode,
    output logic      [DATA_CELL_W-1:0] o_hq_index,
    input  logic      [DATA_CELL_W-1:0] i_hq_data,
    output logic                        o_cell_valid,
    output sdm_cell_t                   o_cell,
    output desc_t                       o_cell_desc,
    output logic      [    COUNT_W-1:0] o_erased_count
);

  localparam int unsigned WORD_W = $bits(cplx_t) + CSI_W;
  localparam int unsigned JOB_DEPTH = 4;

  // ---------------------------------------------------------------------------
  // Stage A, input register
  // ---------------------------------------------------------------------------
  logic     a_valid_r;
  eq_beat_t a_beat_r;
  desc_t    a_desc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      a_valid_r <= 1'b0;
    end else begin
      a_valid_r <= i_eq_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_eq_valid) begin
      a_beat_r <= i_eq;
      a_desc_r <= i_eq_desc;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage B, symbol framing
  // ---------------------------------------------------------------------------
  // The symbol being written stays in cur_* after its last beat so that its
  // count can be judged when the next symbol opens.
  logic                        cur_exists_r;
  logic                        cur_open_r;
  desc_t                       cur_desc_r;
  logic     [CELL_COUNT_W-1:0] cur_count_r;

  logic                        b_take;
  logic                        b_open;
  logic     [CELL_COUNT_W-1:0] b_index;
  // Only mode and parity of the descriptor are read at this stage
  // verilator lint_off UNUSEDSIGNAL
  desc_t                       b_desc;
  // verilator lint_on UNUSEDSIGNAL
  logic                        b_write;

  logic                        prev_pending_r;
  desc_t                       prev_desc_r;
  logic                        prev_good_r;

  logic                        read_active_r;
  desc_t                       read_desc_r;
  logic     [CELL_COUNT_W-1:0] read_count_r;

  logic                        remainder_push;
  sdm_job_t                    remainder_job;
  logic     [     COUNT_W-1:0] erased_count_r;

  assign b_open  = a_valid_r && a_beat_r.first;
  assign b_take  = a_valid_r && (a_beat_r.first || cur_open_r);
  assign b_index = b_open ? '0 : cur_count_r;
  assign b_desc  = b_open ? a_desc_r : cur_desc_r;
  assign b_write = b_take && (b_index < cells_per_symbol(b_desc.mode));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      cur_exists_r   <= 1'b0;
      cur_open_r     <= 1'b0;
      cur_count_r    <= '0;
      prev_pending_r <= 1'b0;
      prev_good_r    <= 1'b0;
      erased_count_r <= '0;
    end else begin
      prev_pending_r <= 1'b0;

      // Close the previous symbol and open the next
      if (b_open) begin
        cur_exists_r   <= 1'b1;
        prev_pending_r <= cur_exists_r;
        prev_good_r    <= (cur_count_r == cells_per_symbol(cur_desc_r.mode));
        if (cur_exists_r && (cur_count_r != cells_per_symbol(cur_desc_r.mode))) begin
          erased_count_r <= erased_count_r + 1'b1;
        end
      end

      if (b_take) begin
        cur_open_r  <= !a_beat_r.last;
        cur_count_r <= (b_index == '1) ? b_index : b_index + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_open) begin
      cur_desc_r  <= a_desc_r;
      prev_desc_r <= cur_desc_r;
    end
  end

  // H(q) lookup for odd symbols
  assign o_hq_rd    = b_write && b_desc.sym_idx[0];
  assign o_hq_mode  = b_desc.mode;
  assign o_hq_index = DATA_CELL_W'(b_index);

  // ---------------------------------------------------------------------------
  // Stage C, readout decision and RAM read
  // ---------------------------------------------------------------------------
  logic                        c_valid_r;
  logic                        c_write_r;
  logic                        c_odd_r;
  logic                        c_last_r;
  logic     [CELL_COUNT_W-1:0] c_index_r;
  logic     [      WORD_W-1:0] c_word_r;
  logic     [ DATA_CELL_W-1:0] c_addr;

  logic                        fill_idle;
  logic                        read_clean;
  logic                        decision_push;
  sdm_job_t                    decision_job;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      c_valid_r <= 1'b0;
      c_write_r <= 1'b0;
    end else begin
      c_valid_r <= b_take;
      c_write_r <= b_write;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_take) begin
      c_odd_r   <= b_desc.sym_idx[0];
      c_last_r  <= a_beat_r.last;
      c_index_r <= b_index;
      c_word_r  <= {a_beat_r.z, a_beat_r.csi};
    end
  end

  // Even symbols are written in arrival order and read through H(q), odd
  // symbols the other way round, at the same address in the same slot.
  assign c_addr = c_odd_r ? i_hq_data : DATA_CELL_W'(c_index_r);

  // The stored symbol is read out clean only if it follows the parity rule,
  // keeps the mode and no erased cells are still owed ahead of it.
  assign read_clean = prev_good_r
                   && (prev_desc_r.sym_idx[0] != cur_desc_r.sym_idx[0])
                   && (prev_desc_r.mode == cur_desc_r.mode)
                   && fill_idle;

  assign decision_push = prev_pending_r && !read_clean;
  assign decision_job.desc = prev_desc_r;
  assign decision_job.start = '0;
  assign decision_job.count = cells_per_symbol(prev_desc_r.mode);

  // ---------------------------------------------------------------------------
  // Stage D, RAM write and clean output
  // ---------------------------------------------------------------------------
  logic                    d_valid_r;
  logic                    d_write_r;
  logic                    d_last_r;
  logic [CELL_COUNT_W-1:0] d_index_r;
  logic [ DATA_CELL_W-1:0] d_addr_r;
  logic [      WORD_W-1:0] d_word_r;
  logic [      WORD_W-1:0] ram_rdata;
  logic                    ram_en;
  logic                    ram_we;
  logic [ DATA_CELL_W-1:0] ram_addr;
  logic                    d_emit;
  logic                    d_remainder;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      d_valid_r <= 1'b0;
      d_write_r <= 1'b0;
    end else begin
      d_valid_r <= c_valid_r;
      d_write_r <= c_write_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_valid_r) begin
      d_last_r  <= c_last_r;
      d_index_r <= c_index_r;
      d_addr_r  <= c_addr;
      d_word_r  <= c_word_r;
    end
  end

  assign ram_en   = i_rst_n && (c_write_r || d_write_r);
  assign ram_we   = d_write_r;
  assign ram_addr = d_write_r ? d_addr_r : c_addr;

  cdm_ram_sp #(
      .DEPTH(DATA_CELLS_8K),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(d_word_r),
      .o_rdata(ram_rdata)
  );

  assign d_emit = d_valid_r && read_active_r && (d_index_r < read_count_r);

  // A readout cut short by its successor leaves the rest of its cells owed
  assign d_remainder = d_valid_r && d_last_r && read_active_r && (d_index_r + 1'b1 < read_count_r);

  always_comb begin
    remainder_push      = 1'b0;
    remainder_job.desc  = read_desc_r;
    remainder_job.start = DATA_CELL_W'(cur_count_r);
    remainder_job.count = read_count_r - cur_count_r;
    if (b_open && read_active_r && (cur_count_r < read_count_r)) begin
      remainder_push = 1'b1;
    end else if (d_remainder) begin
      remainder_push      = 1'b1;
      remainder_job.start = DATA_CELL_W'(d_index_r + 1'b1);
      remainder_job.count = read_count_r - d_index_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      read_active_r <= 1'b0;
      read_count_r  <= '0;
    end else begin
      if (b_open || (d_valid_r && d_last_r)) begin
        read_active_r <= 1'b0;
      end
      if (prev_pending_r && read_clean) begin
        read_active_r <= 1'b1;
        read_count_r  <= cells_per_symbol(prev_desc_r.mode);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (prev_pending_r && read_clean) begin
      read_desc_r <= prev_desc_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Erased cells owed
  // ---------------------------------------------------------------------------
  logic                        job_push;
  sdm_job_t                    job_wdata;
  logic                        job_full;
  logic                        job_empty;
  logic                        job_pop;
  sdm_job_t                    job_head;
  logic                        fill_active_r;
  desc_t                       fill_desc_r;
  logic     [ DATA_CELL_W-1:0] fill_index_r;
  logic     [CELL_COUNT_W-1:0] fill_left_r;
  logic     [             4:0] fill_timer_r;
  logic                        fill_emit;

  // Remainder and decision pushes fall in different stages of a beat
  assign job_push  = remainder_push || decision_push;
  assign job_wdata = remainder_push ? remainder_job : decision_job;

  cdm_fifo #(
      .WIDTH($bits(sdm_job_t)),
      .DEPTH(JOB_DEPTH)
  ) u_jobs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (job_push),
      .i_wdata(job_wdata),
      .o_full (job_full),
      .i_pop  (job_pop),
      .o_rdata(job_head),
      .o_empty(job_empty),
      // The queue count is not needed, full and empty suffice
      // verilator lint_off PINCONNECTEMPTY
      .o_count()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign fill_idle = job_empty && !fill_active_r;
  assign job_pop   = !fill_active_r && !job_empty;
  assign fill_emit = fill_active_r && (fill_timer_r == '0);

  // One erased cell per carrier slot, the same pace as clean cells
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      fill_active_r <= 1'b0;
      fill_left_r   <= '0;
      fill_index_r  <= '0;
      fill_timer_r  <= '0;
    end else begin
      if (fill_emit || d_emit) begin
        fill_timer_r <= 5'(CARRIER_SLOT - 1);
      end else if (fill_timer_r != '0) begin
        fill_timer_r <= fill_timer_r - 1'b1;
      end

      if (job_pop) begin
        fill_active_r <= (job_head.count != '0);
        fill_left_r   <= job_head.count;
        fill_index_r  <= job_head.start;
      end else if (fill_emit) begin
        fill_left_r  <= fill_left_r - 1'b1;
        fill_index_r <= fill_index_r + 1'b1;
        if (fill_left_r == CELL_COUNT_W'(1)) begin
          fill_active_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_pop) begin
      fill_desc_r <= job_head.desc;
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  always_comb begin
    o_cell_valid = d_emit || fill_emit;
    o_cell.first = d_emit ? (d_index_r == '0) : (fill_index_r == '0);
    o_cell.erase = !d_emit;
    o_cell.z     = d_emit ? ram_rdata[WORD_W-1-:$bits(cplx_t)] : '0;
    o_cell.csi   = d_emit ? ram_rdata[CSI_W-1:0] : '0;
    o_cell_desc  = d_emit ? read_desc_r : fill_desc_r;
  end

  assign o_erased_count = erased_count_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_no_job_overflow;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) job_push |-> !job_full;
  endproperty
  a_no_job_overflow :
  assert property (p_no_job_overflow)
  else $error("cdm_sdm_symbol: erased-cell queue overflow");

  property p_one_push;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) !(remainder_push && decision_push);
  endproperty
  a_one_push :
  assert property (p_one_push)
  else $error("cdm_sdm_symbol: two queue pushes in one clock");

  // Clean readout only runs with nothing owed, so the two sources never meet
  property p_clean_exclusive;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) read_active_r |-> !fill_active_r;
  endproperty
  a_clean_exclusive :
  assert property (p_clean_exclusive)
  else $error("cdm_sdm_symbol: clean readout while erased cells are owed");

  property p_beat_spacing;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      i_eq_valid |=> !i_eq_valid [* CARRIER_SLOT - 1];
  endproperty
  a_beat_spacing :
  assert property (p_beat_spacing)
  else $error("cdm_sdm_symbol: data cells closer than one carrier slot");
`endif

  // ---------------------------------------------------------------------------
  // Read before overwrite
  // ---------------------------------------------------------------------------
  // Each cell of the stored symbol is read at its address in the clock before
  // the next symbol's cell is written there.
`ifndef SYNTHESIS
  property p_read_before_write;
    @(posedge i_clk) disable iff (!i_rst_n) (ram_en && ram_we) |-> ($past(
        ram_en && !ram_we
    ) && ($past(
        ram_addr
    ) == ram_addr));
  endproperty
  a_read_before_write :
  assert property (p_read_before_write)
  else $error("cdm_sdm_symbol: cell overwritten before it was read");
`endif

endmodule
