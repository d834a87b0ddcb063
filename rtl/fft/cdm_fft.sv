// =============================================================================
// cdm_fft.sv : memory-based 2K/8K FFT with two symbol buffers
// =============================================================================

module cdm_fft
  import cdm_pkg::*;
  import cdm_fft_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_flush,
    input  logic         i_win_valid,
    input  win_beat_t    i_win,
    input  desc_t        i_win_desc,
    input  logic         i_int_search,
    output pos_rd_req_t  o_pos_req,
    input  pos_rd_data_t i_pos_data,
    input  logic         i_ir_req_valid,
    input  ir_req_beat_t i_ir_req,
    input  desc_t        i_ir_req_desc,
    output logic         o_bin_valid,
    output bin_beat_t    o_bin,
    output desc_t        o_bin_desc,
    output logic         o_ir_valid,
    output ir_beat_t     o_ir,
    output desc_t        o_ir_desc,
    output fft_status_t  o_status
);

  localparam int unsigned BUFFERS = 2;

  // ---------------------------------------------------------------------------
  // Window capture
  // ---------------------------------------------------------------------------
  // A first beat always starts a window at position 0 and discards any part
  // window. Beats outside a window are ignored.
  logic  filling_r;
  pos_t  fill_count_r;
  mode_e fill_mode_r;
  desc_t fill_desc_r;
  logic  fill_buffer_r;
  logic  accept;
  pos_t  accept_pos;
  mode_e accept_mode;
  logic  accept_last;
  logic  write_valid_r;
  logic  write_first_r;
  logic  write_last_r;
  pos_t  write_pos_r;
  cplx_t write_data_r;
  mag_t  write_mag_r;
  mag_t  input_level_r;
  mag_t  window_level;

  assign accept = i_win_valid && (i_win.first || filling_r);
  assign accept_pos = i_win.first ? '0 : fill_count_r;
  assign accept_mode = i_win.first ? i_win_desc.mode : fill_mode_r;
  assign accept_last = (accept_mode == MODE_8K) ? (accept_pos == pos_t'(NU_8K - 1))
                                                : (accept_pos == pos_t'(NU_2K - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      filling_r     <= 1'b0;
      fill_count_r  <= '0;
      fill_mode_r   <= MODE_2K;
      fill_desc_r   <= '0;
      write_valid_r <= 1'b0;
      write_first_r <= 1'b0;
      write_last_r  <= 1'b0;
      write_pos_r   <= '0;
      write_data_r  <= '0;
      write_mag_r   <= '0;
      input_level_r <= '0;
    end else begin
      write_valid_r <= accept;
      if (accept) begin
        filling_r     <= !accept_last;
        fill_count_r  <= accept_pos + 1'b1;
        write_first_r <= i_win.first;
        write_last_r  <= accept_last;
        write_pos_r   <= accept_pos;
        write_data_r  <= i_win.data;
        write_mag_r   <= magnitude(i_win.data);
      end
      if (accept && i_win.first) begin
        fill_mode_r <= i_win_desc.mode;
        fill_desc_r <= i_win_desc;
      end
      if (write_valid_r) begin
        input_level_r <= window_level;
      end
    end
  end

  // The magnitude is registered beside the sample, because the window level
  // feeds the first block shift of the engine in the clock of the hand-over.
  // The shift compares with powers of two only, so the OR of the magnitudes,
  // which has the leading one of the largest, stands for the maximum.
  assign window_level = write_first_r ? write_mag_r : (input_level_r | write_mag_r);

  // ---------------------------------------------------------------------------
  // Buffer hand-over and overrun
  // ---------------------------------------------------------------------------
  // A window that completes while the other buffer is still transformed or
  // read is dropped, and its buffer fills again with the next window.
  logic                window_done;
  logic                process_busy_r;
  logic                process_buffer_r;
  logic                process_free;
  logic                hand_over;
  logic                drop;
  logic                break_pending_r;
  logic  [  SEQ_W-1:0] last_seq_r;
  desc_t               process_desc_r;
  desc_t               hand_desc;
  logic  [COUNT_W-1:0] overrun_count_r;
  logic                engine_busy;
  logic                engine_done;
  logic                symbol_done;
  logic                ir_transform;
  logic  [  EXP_W-1:0] engine_exponent;
  logic                readout_done;

  assign window_done  = write_valid_r && write_last_r;
  assign process_free = !process_busy_r || readout_done;
  assign hand_over    = window_done && process_free;
  assign drop         = window_done && !process_free;

  always_comb begin
    hand_desc = fill_desc_r;
    hand_desc.seq_break = fill_desc_r.seq_break || break_pending_r
                          || (fill_desc_r.seq != last_seq_r + 1'b1);
  end

  // The first symbol after reset or flush carries seq_break
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      fill_buffer_r    <= 1'b0;
      process_buffer_r <= 1'b1;
      process_busy_r   <= 1'b0;
      break_pending_r  <= 1'b1;
      last_seq_r       <= '0;
      process_desc_r   <= '0;
      overrun_count_r  <= '0;
    end else begin
      if (hand_over) begin
        fill_buffer_r    <= !fill_buffer_r;
        process_buffer_r <= fill_buffer_r;
        process_busy_r   <= 1'b1;
        break_pending_r  <= 1'b0;
        last_seq_r       <= fill_desc_r.seq;
        process_desc_r   <= hand_desc;
      end else if (readout_done) begin
        process_busy_r <= 1'b0;
      end
      if (drop) begin
        break_pending_r <= 1'b1;
        overrun_count_r <= overrun_count_r + 1'b1;
      end
    end
  end

  assign o_bin_desc             = process_desc_r;
  assign o_status.overrun_count = overrun_count_r;

  // ---------------------------------------------------------------------------
  // Transform engine
  // ---------------------------------------------------------------------------
  // The inverse transform of a request starts in the clock a symbol transform
  // ends, and always ends before that symbol's carrier pass does, so the next
  // hand-over always finds the engine free.
  logic       [ BANKS-1:0] engine_en;
  logic       [ BANKS-1:0] engine_we;
  bank_addr_t              engine_addr  [BANKS];
  logic       [WORD_W-1:0] engine_wdata [BANKS];
  logic       [WORD_W-1:0] engine_rdata [BANKS];
  logic       [WORD_W-1:0] process_rdata[BANKS];
  logic       [WORD_W-1:0] ir_rdata     [BANKS];
  logic                    ir_start;
  mode_e                   ir_mode;
  mag_t                    ir_input_max;

  assign symbol_done  = engine_done && !ir_transform;
  assign engine_rdata = ir_transform ? ir_rdata : process_rdata;

  cdm_fft_engine u_engine (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_flush    (i_flush),
      .i_start    (hand_over || ir_start),
      .i_half     (ir_start),
      .i_mode     (ir_start ? ir_mode : fill_mode_r),
      .i_input_max(ir_start ? ir_input_max : window_level),
      .o_busy     (engine_busy),
      .o_done     (engine_done),
      .o_exponent (engine_exponent),
      .o_ram_en   (engine_en),
      .o_ram_we   (engine_we),
      .o_ram_addr (engine_addr),
      .o_ram_wdata(engine_wdata),
      .i_ram_rdata(engine_rdata)
  );

  // ---------------------------------------------------------------------------
  // Impulse-response memory
  // ---------------------------------------------------------------------------
  cdm_fft_ir u_ir (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_flush       (i_flush),
      .i_req_valid   (i_ir_req_valid),
      .i_req         (i_ir_req),
      .i_req_desc    (i_ir_req_desc),
      .i_symbol_done (symbol_done),
      .o_start       (ir_start),
      .o_mode        (ir_mode),
      .o_input_max   (ir_input_max),
      .o_transform   (ir_transform),
      .i_done        (engine_done && ir_transform),
      .i_exponent    (engine_exponent),
      .i_engine_en   (engine_en),
      .i_engine_we   (engine_we),
      .i_engine_addr (engine_addr),
      .i_engine_wdata(engine_wdata),
      .o_engine_rdata(ir_rdata),
      .o_ir_valid    (o_ir_valid),
      .o_ir          (o_ir),
      .o_ir_desc     (o_ir_desc),
      .o_drop_count  (o_status.ir_drop_count)
  );

  // ---------------------------------------------------------------------------
  // Read-out
  // ---------------------------------------------------------------------------
  logic       [BANKS-1:0] readout_en;
  bank_addr_t             readout_addr [BANKS];
  logic                   readout_busy;

  cdm_fft_readout u_readout (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush),
      .i_start     (symbol_done),
      .i_mode      (process_desc_r.mode),
      .i_exponent  (engine_exponent),
      .i_int_search(i_int_search),
      .o_busy      (readout_busy),
      .o_done      (readout_done),
      .o_pos_req   (o_pos_req),
      .i_pos_data  (i_pos_data),
      .o_ram_en    (readout_en),
      .o_ram_addr  (readout_addr),
      .i_ram_rdata (process_rdata),
      .o_bin_valid (o_bin_valid),
      .o_bin       (o_bin)
  );

  // ---------------------------------------------------------------------------
  // Symbol buffers
  // ---------------------------------------------------------------------------
  logic [WORD_W-1:0] ram_rdata[BUFFERS][BANKS];

  for (genvar buffer = 0; buffer < BUFFERS; buffer++) begin : g_buffer
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic                    fill_side;
      logic                    ram_en;
      logic                    ram_we;
      bank_addr_t              ram_addr;
      logic       [WORD_W-1:0] ram_wdata;

      assign fill_side = (fill_buffer_r == 1'(buffer));

      always_comb begin
        if (fill_side) begin
          ram_en    = write_valid_r && (bank_of(write_pos_r) == bank_t'(bank));
          ram_we    = 1'b1;
          ram_addr  = addr_of(write_pos_r);
          ram_wdata = write_data_r;
        end else begin
          ram_en    = (engine_en[bank] && !ir_transform) || readout_en[bank];
          ram_we    = engine_we[bank] && !ir_transform;
          ram_addr  = (engine_en[bank] && !ir_transform) ? engine_addr[bank] : readout_addr[bank];
          ram_wdata = engine_wdata[bank];
        end
      end

      cdm_ram_sp #(
          .DEPTH(BANK_DEPTH),
          .WIDTH(WORD_W)
      ) u_bank (
          .i_clk  (i_clk),
          .i_en   (ram_en),
          .i_we   (ram_we),
          .i_addr (ram_addr),
          .i_wdata(ram_wdata),
          .o_rdata(ram_rdata[buffer][bank])
      );
    end
  end

  assign process_rdata = ram_rdata[process_buffer_r];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  property p_buffers_apart;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
    process_busy_r |-> (process_buffer_r != fill_buffer_r);
  endproperty
  a_buffers_apart :
  assert property (p_buffers_apart)
  else $error("cdm_fft: fill and transform share a buffer");

  property p_engine_readout_apart;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
    !(engine_busy && !ir_transform && readout_busy);
  endproperty
  a_engine_readout_apart :
  assert property (p_engine_readout_apart)
  else $error("cdm_fft: transform and read-out overlap");

  property p_symbol_first;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) hand_over |-> !engine_busy;
  endproperty
  a_symbol_first :
  assert property (p_symbol_first)
  else $error("cdm_fft: symbol transform delayed by the inverse transform");

  property p_process_owner;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
    ((engine_busy && !ir_transform) || readout_busy) |-> process_busy_r;
  endproperty
  a_process_owner :
  assert property (p_process_owner)
  else $error("cdm_fft: buffer processed without an owner");

  property p_desc_stable;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
    (o_bin_valid && !(o_bin.pass == PASS_PILOT && o_bin.first)) |-> $stable(
        o_bin_desc
    );
  endproperty
  a_desc_stable :
  assert property (p_desc_stable)
  else $error("cdm_fft: descriptor changed within a symbol");
`endif

  // ---------------------------------------------------------------------------
  // Symbol hand-over
  // ---------------------------------------------------------------------------
  // A symbol is handed over whole, transformed once and read out once before
  // the next, and its buffer is never written meanwhile.
`ifndef SYNTHESIS
  localparam logic [1:0] CHECK_IDLE = 2'd0;
  localparam logic [1:0] CHECK_HANDED = 2'd1;
  localparam logic [1:0] CHECK_TRANSFORMED = 2'd2;

  logic [         1:0] check_stage_r;
  logic [FFT_ADDR_W:0] check_beats_r;
  logic [FFT_ADDR_W:0] check_length;
  logic                check_dropped_r;

  assign check_length = (fill_mode_r == MODE_8K) ? (FFT_ADDR_W + 1)'(NU_8K)
                                                 : (FFT_ADDR_W + 1)'(NU_2K);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      check_stage_r   <= CHECK_IDLE;
      check_beats_r   <= '0;
      check_dropped_r <= 1'b1;
    end else begin
      if (hand_over) begin
        check_stage_r   <= CHECK_HANDED;
        check_dropped_r <= 1'b0;
      end else if (symbol_done) begin
        check_stage_r <= CHECK_TRANSFORMED;
      end else if (readout_done) begin
        check_stage_r <= CHECK_IDLE;
      end
      if (drop) begin
        check_dropped_r <= 1'b1;
      end
      if (accept) begin
        check_beats_r <= (i_win.first ? '0 : check_beats_r) + 1'b1;
      end
    end
  end

  property p_access_handed;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      ((|engine_en && !ir_transform) || |readout_en) |->
      (process_busy_r && (process_buffer_r != fill_buffer_r));
  endproperty
  a_access_handed :
  assert property (p_access_handed)
  else $error("cdm_fft: buffer read while it is written");

  property p_hand_over_free;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      hand_over |->
      ((check_stage_r == CHECK_IDLE) || ((check_stage_r == CHECK_TRANSFORMED) && readout_done));
  endproperty
  a_hand_over_free :
  assert property (p_hand_over_free)
  else $error("cdm_fft: symbol handed over before the last was read out");

  property p_transform_once;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      symbol_done |-> (check_stage_r == CHECK_HANDED);
  endproperty
  a_transform_once :
  assert property (p_transform_once)
  else $error("cdm_fft: symbol transform without a hand-over");

  property p_readout_once;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      readout_done |-> (check_stage_r == CHECK_TRANSFORMED);
  endproperty
  a_readout_once :
  assert property (p_readout_once)
  else $error("cdm_fft: read-out without a transformed symbol");

  property p_window_whole;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      hand_over |-> (check_beats_r == check_length);
  endproperty
  a_window_whole :
  assert property (p_window_whole)
  else $error("cdm_fft: part window handed over");

  property p_break_after_drop;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      (hand_over && check_dropped_r) |=> o_bin_desc.seq_break;
  endproperty
  a_break_after_drop :
  assert property (p_break_after_drop)
  else $error("cdm_fft: symbol after a drop without seq_break");
`endif

endmodule
