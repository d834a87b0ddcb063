// =============================================================================
// cdm_fft_prove.sv : proof harness for the FFT symbol buffers
// =============================================================================

module cdm_fft_prove
  import cdm_pkg::*;
  import cdm_fft_pkg::*;
(
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_flush,
    input logic         i_win_valid,
    input win_beat_t    i_win,
    input desc_t        i_win_desc,
    input logic         i_int_search,
    input pos_rd_data_t i_pos_data,
    input logic         i_ir_req_valid,
    input ir_req_beat_t i_ir_req,
    input desc_t        i_ir_req_desc
);

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  // The engine, read-out, impulse-response memory and banks are cut out, so
  // their outputs are free apart from the contracts assumed below.
  pos_rd_req_t pos_req;
  logic        bin_valid;
  bin_beat_t   bin;
  desc_t       bin_desc;
  logic        ir_valid;
  ir_beat_t    ir;
  desc_t       ir_desc;
  fft_status_t status;

  cdm_fft dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_win_valid   (i_win_valid),
      .i_win         (i_win),
      .i_win_desc    (i_win_desc),
      .i_int_search  (i_int_search),
      .o_pos_req     (pos_req),
      .i_pos_data    (i_pos_data),
      .i_ir_req_valid(i_ir_req_valid),
      .i_ir_req      (i_ir_req),
      .i_ir_req_desc (i_ir_req_desc),
      .o_bin_valid   (bin_valid),
      .o_bin         (bin),
      .o_bin_desc    (bin_desc),
      .o_ir_valid    (ir_valid),
      .o_ir          (ir),
      .o_ir_desc     (ir_desc),
      .o_status      (status)
  );

  // ---------------------------------------------------------------------------
  // Sub-module contracts
  // ---------------------------------------------------------------------------
  logic init_r = 1'b1;
  logic run;
  logic fresh_r;
  logic engine_start;
  logic engine_busy_r;
  logic engine_start_r;
  logic readout_busy_r;
  logic readout_start_r;
  logic readout_done_r;
  logic ir_start_r;
  logic ir_transform_r;
  logic ir_done_r;

  assign run          = i_rst_n && !i_flush;
  assign engine_start = dut.hand_over || dut.ir_start;

  always_ff @(posedge i_clk) begin
    init_r          <= 1'b0;
    fresh_r         <= !run;
    engine_busy_r   <= dut.engine_busy;
    engine_start_r  <= engine_start;
    readout_busy_r  <= dut.readout_busy;
    readout_start_r <= dut.symbol_done;
    readout_done_r  <= dut.readout_done;
    ir_start_r      <= dut.ir_start;
    ir_transform_r  <= dut.ir_transform;
    ir_done_r       <= dut.engine_done && dut.ir_transform;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    if (!init_r && fresh_r) begin
      assume (!dut.engine_busy && !dut.engine_done);
      assume (!dut.readout_busy && !dut.readout_done);
      assume (!dut.ir_transform && !dut.ir_start);
    end
    if (!init_r && !fresh_r) begin
      // Engine: a start while idle makes it busy, a start while busy is
      // ignored, and done follows the clock in which busy falls.
      assume (!dut.engine_busy || engine_busy_r || engine_start_r);
      assume (!(engine_start_r && !engine_busy_r) || dut.engine_busy);
      assume (dut.engine_done == (engine_busy_r && !dut.engine_busy));
      // Read-out: busy from a start while idle until the clock after done
      assume (dut.readout_busy == ((readout_start_r && !readout_busy_r) ||
                                   (readout_busy_r && !readout_done_r)));
      // Impulse-response memory: transforms from the clock after its start
      // until the clock after the engine's done
      assume (dut.ir_transform == (ir_start_r || (ir_transform_r && !ir_done_r)));
      assume (!dut.ir_start || (dut.symbol_done && !dut.ir_transform));
    end
    assume (!dut.readout_done || dut.readout_busy);
    assume (!(|dut.engine_en) || dut.engine_busy);
    assume (!(|dut.readout_en) || dut.readout_busy);
    // The inverse transform is shorter than the carrier pass of its symbol
    assume (!(dut.readout_done && dut.ir_transform));
  end

  // ---------------------------------------------------------------------------
  // Symbol model
  // ---------------------------------------------------------------------------
  // stage_r follows one symbol through hand-over, transform and read-out.
  localparam logic [1:0] STAGE_IDLE = 2'd0;
  localparam logic [1:0] STAGE_HANDED = 2'd1;
  localparam logic [1:0] STAGE_TRANSFORMED = 2'd2;

  logic  [         1:0] stage_r;
  logic                 buffer_r;
  logic  [FFT_ADDR_W:0] beats_r;
  mode_e                window_mode_r;
  desc_t                window_desc_r;
  logic                 handed_r;
  desc_t                handed_desc_r;
  logic                 dropped_r;
  logic                 handed_dropped_r;
  logic                 window_first;
  logic  [FFT_ADDR_W:0] window_length;

  assign window_first = dut.accept && i_win.first;
  assign window_length = (window_mode_r == MODE_8K) ? (FFT_ADDR_W + 1)'(NU_8K)
                                                    : (FFT_ADDR_W + 1)'(NU_2K);

  always_ff @(posedge i_clk) begin
    handed_r <= run && dut.hand_over;
    if (!run) begin
      stage_r       <= STAGE_IDLE;
      buffer_r      <= 1'b0;
      beats_r       <= '0;
      window_mode_r <= MODE_2K;
      window_desc_r <= '0;
      dropped_r     <= 1'b1;
    end else begin
      if (dut.hand_over) begin
        stage_r          <= STAGE_HANDED;
        buffer_r         <= dut.fill_buffer_r;
        handed_desc_r    <= window_desc_r;
        handed_dropped_r <= dropped_r;
        dropped_r        <= 1'b0;
      end else if (dut.symbol_done) begin
        stage_r <= STAGE_TRANSFORMED;
      end else if (dut.readout_done) begin
        stage_r <= STAGE_IDLE;
      end
      if (dut.drop) begin
        dropped_r <= 1'b1;
      end

      // Beats taken since the window's first beat
      if (dut.accept) begin
        beats_r <= (window_first ? '0 : beats_r) + 1'b1;
      end
      if (window_first) begin
        window_mode_r <= i_win_desc.mode;
        window_desc_r <= i_win_desc;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic engine_access;
  logic readout_access;

  assign engine_access  = |dut.engine_en && !dut.ir_transform;
  assign readout_access = |dut.readout_en;

  always_ff @(posedge i_clk) begin
    if (!init_r && run) begin
      // The engine and read-out touch only the handed buffer, never the one
      // being written
      a_access_handed :
      assert (!(engine_access || readout_access) ||
                                ((stage_r != STAGE_IDLE) && (dut.process_buffer_r == buffer_r)));
      a_fill_apart :
      assert (!(dut.write_valid_r && (stage_r != STAGE_IDLE)) || (dut.fill_buffer_r != buffer_r));
      // Each symbol is handed over once, transformed once and read out once,
      // before the next is handed over
      a_hand_over_free :
      assert (!dut.hand_over || (stage_r == STAGE_IDLE) ||
                                 ((stage_r == STAGE_TRANSFORMED) && dut.readout_done));
      a_engine_free : assert (!dut.hand_over || !dut.engine_busy);
      a_transform_once : assert (!dut.symbol_done || (stage_r == STAGE_HANDED));
      a_readout_once : assert (!dut.readout_done || (stage_r == STAGE_TRANSFORMED));
      // A symbol is handed over whole, at its last beat, with its descriptor
      a_window_whole : assert (!dut.hand_over || (beats_r == window_length));
      a_window_end : assert (!dut.window_done || (dut.hand_over != dut.drop));
      a_descriptor :
      assert (!handed_r || ((bin_desc.seq == handed_desc_r.seq) &&
                                           (bin_desc.mode == handed_desc_r.mode) &&
                                           (bin_desc.sym_idx == handed_desc_r.sym_idx)));
      // A symbol dropped, or the first after reset or flush, breaks the sequence
      a_break_after_drop : assert (!(handed_r && handed_dropped_r) || bin_desc.seq_break);
    end
  end

  // Induction invariants, on design state read by hierarchical name
  always_ff @(posedge i_clk) begin
    if (!init_r && run) begin
      inv_mode : assert ((window_mode_r == dut.fill_mode_r) && (window_desc_r == dut.fill_desc_r));
      inv_beats : assert (!dut.filling_r || (beats_r == (FFT_ADDR_W + 1)'(dut.fill_count_r)));
      inv_write :
      assert (!dut.write_valid_r ||
                          ((beats_r == (FFT_ADDR_W + 1)'(dut.write_pos_r) + 1'b1) &&
                           (dut.write_last_r == (beats_r == window_length))));
      inv_fill_bound :
      assert (!dut.filling_r || ((FFT_ADDR_W + 1)'(dut.fill_count_r) < window_length));
      inv_stage : assert (stage_r != 2'd3);
      inv_owner : assert ((stage_r == STAGE_IDLE) == !dut.process_busy_r);
      inv_buffers :
      assert ((stage_r == STAGE_IDLE) ||
                            ((dut.process_buffer_r == buffer_r) &&
                             (dut.fill_buffer_r != buffer_r)));
      inv_idle :
      assert ((stage_r != STAGE_IDLE) ||
                         (!dut.engine_busy && !dut.ir_transform && !dut.readout_busy));
      inv_handed :
      assert ((stage_r != STAGE_HANDED) ||
                           ((dut.engine_busy || dut.engine_done) && !dut.ir_transform &&
                            !dut.readout_busy));
      inv_transformed :
      assert ((stage_r != STAGE_TRANSFORMED) ||
                                (dut.readout_busy && (!dut.engine_busy || dut.ir_transform)));
      inv_break : assert (dropped_r == dut.break_pending_r);
    end
  end

  always_comb begin
    if (!init_r) begin
      c_second_write : cover (run && dut.write_valid_r && (beats_r == 2));
      c_restart : cover (run && window_first && (beats_r == 2));
    end
  end

endmodule
