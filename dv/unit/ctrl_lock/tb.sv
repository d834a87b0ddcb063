// =============================================================================
// tb.sv : cdm_ctrl lock state machine and interrupts against a model
// =============================================================================

module tb;
  import cdm_pkg::*;
  import cdm_regs_pkg::*;

  localparam int unsigned RANDOM_CYCLES = 400000;
  localparam int unsigned GUARD_CYCLES = 4;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Design and models
  // ---------------------------------------------------------------------------
  logic                 psel;
  logic                 penable;
  logic                 pwrite;
  logic          [17:0] paddr;
  logic          [31:0] pwdata;
  logic          [ 3:0] pstrb;
  logic          [ 2:0] pprot;
  logic                 pready;
  logic          [31:0] prdata;
  logic                 pslverr;

  cfg_t                 cfg;
  logic                 flush;
  logic                 agc_restart;
  logic                 acq_start;
  logic                 int_start;
  logic                 int_search;
  logic                 lock;
  logic                 irq;
  logic                 symbol_tick;
  cfg_req_t             cfg_req;
  cfg_rsp_t             sdm_rsp;
  cfg_rsp_t             chest_rsp;
  cfg_rsp_t             eqm_rsp;
  logic                 carrier_arm;
  logic                 capture_start;
  pos_rd_req_t          pos_req       [POS_PORTS];
  pos_rd_data_t         pos_data      [POS_PORTS];
  fe_status_t           fe_status;
  acq_status_t          acq_status;
  fft_status_t          fft_status;
  chest_status_t        chest_status;
  sdm_status_t          sdm_status;
  vit_status_t          vit_status;
  outer_status_t        outer_status;
  tps_status_t          tps_status;
  trk_status_t          trk_status;
  meas_status_t         meas_status;

  ctrl_apb_master apb (
      .clk    (clk),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .pready (pready),
      .prdata (prdata),
      .pslverr(pslverr)
  );

  assign sdm_rsp   = '0;
  assign chest_rsp = '0;
  assign eqm_rsp   = '0;

  cdm_ctrl dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_psel         (psel),
      .i_penable      (penable),
      .i_pwrite       (pwrite),
      .i_paddr        (paddr),
      .i_pwdata       (pwdata),
      .i_pstrb        (pstrb),
      .i_pprot        (pprot),
      .o_pready       (pready),
      .o_prdata       (prdata),
      .o_pslverr      (pslverr),
      .o_cfg          (cfg),
      .o_flush        (flush),
      .o_agc_restart  (agc_restart),
      .o_acq_start    (acq_start),
      .o_int_start    (int_start),
      .o_int_search   (int_search),
      .o_lock         (lock),
      .o_irq          (irq),
      .o_carrier_arm  (carrier_arm),
      .o_capture_start(capture_start),
      .i_symbol_tick  (symbol_tick),
      .o_gain_hold    (),
      .o_bb_band      (),
      .o_bb_hyst      (),
      .o_tuner_band   (),
      .i_gain_step    (1'b0),
      .i_tuner_step   (1'b0),
      .o_cfg_req      (cfg_req),
      .i_sdm_cfg_rsp  (sdm_rsp),
      .i_chest_cfg_rsp(chest_rsp),
      .i_eqm_cfg_rsp  (eqm_rsp),
      .i_pos_req      (pos_req),
      .o_pos_data     (pos_data),
      .i_fe_status    (fe_status),
      .i_acq_status   (acq_status),
      .i_fft_status   (fft_status),
      .i_chest_status (chest_status),
      .i_sdm_status   (sdm_status),
      .i_vit_status   (vit_status),
      .i_outer_status (outer_status),
      .i_tps_status   (tps_status),
      .i_trk_status   (trk_status),
      .i_meas_status  (meas_status)
  );

  // ---------------------------------------------------------------------------
  // Lock state machine model from the specification
  // ---------------------------------------------------------------------------
  typedef enum int {
    S_IDLE       = 0,
    S_AGC        = 1,
    S_CP_SEARCH  = 2,
    S_INT_SEARCH = 3,
    S_LOOP       = 4,
    S_FILL       = 5,
    S_SYNC       = 6,
    S_LOCKED     = 7
  } state_e;

  // transition causes, counted for coverage
  typedef enum int {
    C_ENABLE,
    C_PROGRESS,
    C_RELOCK,
    C_TIMEOUT,
    C_INT_FAIL,
    C_MODE_CHANGE,
    C_RETUNE,
    C_SOFT_RESET,
    C_DISABLE,
    C_LOOP_LOST,
    C_FRAME_LOST,
    C_MISMATCH,
    C_COUNT
  } cause_e;

  state_e             m_state;
  bit                 m_lock;
  int unsigned        fit_falls = 0;
  int unsigned        fit_rises = 0;
  int unsigned        fit_entries = 0;
  int unsigned        reacquire_waits = 0;
  int unsigned        reacquire_kept = 0;
  state_e             m_previous;
  bit                 m_flush;
  bit                 m_agc_restart;
  bit                 m_acq_start;
  bit                 m_relocking;
  int unsigned        relock_timeouts = 0;
  int unsigned        relock_entries = 0;
  int unsigned        sync_relocks = 0;
  int unsigned        m_guard;
  int unsigned        m_clocks;
  int unsigned        m_ticks;
  int unsigned        m_restarts;
  logic        [ 7:0] m_raw;
  logic        [ 7:0] m_enable;
  int unsigned        m_stat_symbols;
  int unsigned        m_stat_ticks;
  int unsigned        stat_windows = 0;
  int unsigned        stat_busy_windows = 0;
  int unsigned        stat_reads = 0;
  logic        [31:0] m_stat_base           [           7];
  logic        [31:0] m_stat_counts         [           7];
  bit                 m_soft_reset;
  bit                 m_acq_enable;
  bit                 m_auto_mode;
  logic        [ 2:0] m_loop_wait;
  bit                 m_need_frame;
  int unsigned        m_tick_clocks;
  int unsigned        m_timeout             [S_AGC:S_SYNC];
  int unsigned        errors = 0;
  int unsigned        cycle = 0;
  int unsigned        seen                  [           8] [8][C_COUNT];
  int unsigned        timeouts_seen         [           8];
  int unsigned        lock_collisions = 0;

  function automatic void model_reset();
    m_state        = S_IDLE;
    m_lock         = 1'b0;
    m_previous     = S_IDLE;
    m_flush        = 1'b0;
    m_agc_restart  = 1'b0;
    m_acq_start    = 1'b0;
    m_relocking    = 1'b0;
    m_guard        = 0;
    m_clocks       = 0;
    m_ticks        = 0;
    m_restarts     = 0;
    m_raw          = '0;
    m_enable       = '0;
    m_soft_reset   = 1'b0;
    m_acq_enable   = 1'b0;
    m_auto_mode    = 1'b0;
    m_loop_wait    = (LOCK_CFG_RESET & LOCK_CFG_LOOP_WAIT_MASK) >> LOCK_CFG_LOOP_WAIT_SHIFT;
    m_need_frame   = (LOCK_CFG_RESET & LOCK_CFG_NEED_FRAME_MASK) >> LOCK_CFG_NEED_FRAME_SHIFT;
    m_stat_symbols = (STAT_CFG_RESET & STAT_CFG_SYMBOLS_MASK) >> STAT_CFG_SYMBOLS_SHIFT;
    m_stat_ticks   = 0;
    for (int count = 0; count < 7; count++) begin
      m_stat_base[count]   = '0;
      m_stat_counts[count] = '0;
    end
    m_tick_clocks = (TICK_CLOCKS_RESET & TICK_CLOCKS_CLOCKS_MASK) >> TICK_CLOCKS_CLOCKS_SHIFT;
    m_timeout[S_AGC] = TO_AGC_RESET & TO_AGC_SYMBOLS_MASK;
    m_timeout[S_CP_SEARCH] = TO_CP_RESET & TO_CP_SYMBOLS_MASK;
    m_timeout[S_INT_SEARCH] = TO_INT_RESET & TO_INT_SYMBOLS_MASK;
    m_timeout[S_LOOP] = TO_LOOP_RESET & TO_LOOP_SYMBOLS_MASK;
    m_timeout[S_FILL] = TO_FILL_RESET & TO_FILL_SYMBOLS_MASK;
    m_timeout[S_SYNC] = TO_SYNC_RESET & TO_SYNC_SYMBOLS_MASK;
  endfunction

  // derived conditions of the specification
  function automatic bit mismatch();
    return tps_status.frame_sync && tps_status.phase_mismatch;
  endfunction

  function automatic bit phase_lost();
    return !chest_status.pilot_phase_ok || chest_status.pilot_phase_fail || mismatch();
  endfunction

  function automatic bit loops_lost();
    return (m_loop_wait[0] && !trk_status.car_lock) || (m_loop_wait[1] && !trk_status.sam_lock) ||
        (m_loop_wait[2] && !trk_status.tim_lock);
  endfunction

  // from FILL on only the carrier and sampling detectors relock
  function automatic bit offsets_lost();
    return (m_loop_wait[0] && !trk_status.car_lock) || (m_loop_wait[1] && !trk_status.sam_lock);
  endfunction

  function automatic bit fit_lost();
    return m_loop_wait[2] && !trk_status.tim_fit;
  endfunction

  function automatic bit frame_lost();
    return m_need_frame && !tps_status.frame_sync;
  endfunction

  function automatic bit track_lost();
    return phase_lost() || offsets_lost();
  endfunction

  // running totals in the order of the STAT_* registers
  function automatic logic [31:0] stat_total(input int count);
    unique case (count)
      0: return vit_status.total_errors;
      1: return vit_status.total_bits;
      2: return outer_status.corrected_bytes;
      3: return outer_status.corrected_bits;
      4: return outer_status.uncorrectable;
      5: return outer_status.packet_count;
      default: return outer_status.drop_count;
    endcase
  endfunction

  // read value of the registers this test checks
  function automatic logic [31:0] reg_expected(input logic [17:0] addr);
    unique case (int'({
      addr[17:2], 2'b00
    }))
      LOCK_STATE:         return (32'(m_lock) << LOCK_STATE_LOCK_SHIFT) | 32'(m_state);
      RESTART_COUNT:      return m_restarts;
      IRQ_RAW:            return 32'(m_raw);
      IRQ_STATUS:         return 32'(m_raw) & 32'(m_enable);
      IRQ_ENABLE:         return 32'(m_enable);
      CTRL:               return (32'(m_acq_enable) << CTRL_ACQ_ENABLE_SHIFT) | 32'(m_soft_reset);
      STAT_BER_ERRORS:    return m_stat_counts[0];
      STAT_BER_BITS:      return m_stat_counts[1];
      STAT_RS_BYTES:      return m_stat_counts[2];
      STAT_RS_BITS:       return m_stat_counts[3];
      STAT_UNCORRECTABLE: return m_stat_counts[4];
      STAT_PACKETS:       return m_stat_counts[5];
      STAT_DROPS:         return m_stat_counts[6];
      default:            return 'x;
    endcase
  endfunction

  bit          in_transfer;
  logic [17:0] xfer_addr;
  logic [31:0] xfer_expected;

  always @(posedge clk) begin
    state_e             next;
    cause_e             cause;
    bit                 flush_next;
    bit                 agc_restart_next;
    bit                 relock_next;
    bit                 lock_next;
    bit                 restart;
    bit                 retune;
    bit                 usable;
    bit                 tick;
    bit                 timed_out;
    bit                 entry;
    logic        [ 7:0] clear;
    logic        [ 7:0] events;
    bit                 stat_restart;
    bit                 stat_end;
    bit                 write_pending;
    int unsigned        write_offset;
    logic        [31:0] write_data;

    cycle++;
    if (!rst_n) begin
      model_reset();
      in_transfer = 1'b0;
    end else begin
      // outputs in this cycle
      if (dut.u_lock.o_state !== 3'(m_state) || flush !== m_flush ||
          agc_restart !== m_agc_restart || lock !== m_lock ||
          int_search !== (m_state == S_INT_SEARCH) || acq_start !== m_acq_start ||
          int_start !== (m_state == S_INT_SEARCH && m_previous != S_INT_SEARCH) ||
          irq !== |(m_raw & m_enable)) begin
        $error(
            "cycle %0d: state %0d flush %b agc_restart %b lock %b int_search %b acq_start %b int_start %b irq %b, expected state %0d flush %b agc_restart %b acq_start %b",
            cycle, dut.u_lock.o_state, flush, agc_restart, lock, int_search, acq_start, int_start,
            irq, m_state, m_flush, m_agc_restart, m_acq_start);
        errors++;
      end

      // APB: expected read at the setup cycle, register writes at completion
      if (psel && !in_transfer) begin
        in_transfer   = 1'b1;
        xfer_addr     = paddr;
        xfer_expected = reg_expected(paddr);
      end
      retune        = 1'b0;
      clear         = '0;
      write_pending = 1'b0;
      if (in_transfer && psel && penable && pready) begin
        in_transfer = 1'b0;
        if (!pwrite && int'({paddr[17:2], 2'b00}) >= STAT_BER_ERRORS &&
            int'({paddr[17:2], 2'b00}) <= STAT_DROPS) begin
          stat_reads++;
        end
        if (!pwrite && xfer_expected !== 'x && prdata !== xfer_expected) begin
          $error("cycle %0d: read %h = %h, expected %h", cycle, paddr, prdata, xfer_expected);
          errors++;
        end
        if (pwrite && !pslverr && pstrb == 4'hF) begin
          if (int'({paddr[17:2], 2'b00}) == CTRL) begin
            m_soft_reset = pwdata[CTRL_SOFT_RESET_SHIFT];
            m_acq_enable = pwdata[CTRL_ACQ_ENABLE_SHIFT];
            retune       = pwdata[CTRL_RETUNE_SHIFT];
          end else if (int'({paddr[17:2], 2'b00}) == IRQ_STATUS) begin
            clear = pwdata[7:0];
          end else begin
            // other fields act from the next cycle
            write_pending = 1'b1;
            write_offset  = {paddr[17:2], 2'b00};
            write_data    = pwdata;
          end
        end
      end

      // ticks of the present step
      tick = 1'b0;
      if (m_state inside {S_AGC, S_CP_SEARCH}) begin
        m_clocks++;
        if (m_clocks >= m_tick_clocks) begin
          tick     = 1'b1;
          m_clocks = 0;
        end
      end else if (m_state inside {S_INT_SEARCH, S_LOOP, S_FILL, S_SYNC}) begin
        tick = symbol_tick;
      end
      timed_out = tick && (m_ticks + 1 >= m_timeout[m_state]);
      if (tick) m_ticks++;

      // control events, then transitions, then the timeout
      next             = m_state;
      cause            = C_PROGRESS;
      flush_next       = 1'b0;
      agc_restart_next = 1'b0;
      restart          = 1'b0;
      usable           = !m_flush && m_guard == 0;
      if (m_soft_reset) begin
        next             = S_IDLE;
        flush_next       = 1'b1;
        agc_restart_next = 1'b1;
        cause            = C_SOFT_RESET;
      end else if (!m_acq_enable) begin
        next             = S_IDLE;
        flush_next       = (m_state != S_IDLE) || retune;
        agc_restart_next = (m_state != S_IDLE);
        cause            = C_DISABLE;
      end else if (m_state == S_IDLE) begin
        // enabling starts at AGC, a retune written with it only adds a flush
        next       = S_AGC;
        flush_next = retune;
        cause      = retune ? C_RETUNE : C_ENABLE;
      end else if (retune) begin
        next       = S_CP_SEARCH;
        flush_next = 1'b1;
        cause      = C_RETUNE;
      end else begin
        if (usable && m_auto_mode && acq_status.mode_change && m_state >= S_INT_SEARCH) begin
          next       = S_CP_SEARCH;
          flush_next = 1'b1;
          cause      = C_MODE_CHANGE;
          m_restarts++;
        end else if (usable) begin
          unique case (m_state)
            S_AGC:       if (fe_status.agc_lock) next = S_CP_SEARCH;
            S_CP_SEARCH: if (acq_status.found) next = S_INT_SEARCH;
            S_INT_SEARCH: begin
              if (acq_status.int_fail) begin
                restart = 1'b1;
                cause   = C_INT_FAIL;
              end else if (acq_status.int_done) begin
                next = S_LOOP;
              end
            end
            S_LOOP:      if (!phase_lost() && !loops_lost()) next = S_FILL;
            S_FILL: begin
              if (track_lost()) next = S_LOOP;
              else if (chest_status.est_valid) next = S_SYNC;
            end
            S_SYNC: begin
              if (track_lost()) next = S_LOOP;
              else if (!chest_status.est_valid) next = S_FILL;
              else if (outer_status.delivering && !frame_lost() && !trk_status.reacquiring) begin
                next = S_LOCKED;
              end
            end
            S_LOCKED: begin
              if (track_lost()) next = S_LOOP;
              else if (!chest_status.est_valid) next = S_FILL;
              else if (!outer_status.delivering || frame_lost()) next = S_SYNC;
            end
            default:     ;
          endcase
          if (next < m_state) begin
            cause = C_RELOCK;
            if (next == S_LOOP && offsets_lost()) cause = C_LOOP_LOST;
            else if (next == S_LOOP && mismatch() && chest_status.pilot_phase_ok &&
                     !chest_status.pilot_phase_fail) begin
              cause = C_MISMATCH;
            end else if (next == S_SYNC && outer_status.delivering) cause = C_FRAME_LOST;
          end
        end
        if (next == m_state && !flush_next && !restart && timed_out) begin
          restart = 1'b1;
          cause   = C_TIMEOUT;
          timeouts_seen[m_state]++;
          if (m_relocking) relock_timeouts++;
        end
        if (restart) begin
          next             = S_AGC;
          flush_next       = 1'b1;
          agc_restart_next = 1'b1;
          m_restarts++;
        end
      end

      // statistics window, restarted by a flush and its guard cycles
      stat_restart = m_flush || m_guard != 0;
      stat_end     = !stat_restart && symbol_tick && (m_stat_ticks + 1 >= m_stat_symbols);
      if (stat_restart || stat_end) m_stat_ticks = 0;
      else if (symbol_tick) m_stat_ticks++;
      if (stat_end) begin
        bit busy;
        busy = 1'b0;
        stat_windows++;
        for (int count = 0; count < 7; count++) begin
          m_stat_counts[count] = stat_total(count) - m_stat_base[count];
          if (m_stat_counts[count] != 0) busy = 1'b1;
        end
        if (busy) stat_busy_windows++;
      end
      if (stat_restart || stat_end) begin
        for (int count = 0; count < 7; count++) m_stat_base[count] = stat_total(count);
      end

      // o_lock follows LOCKED and the fit of the latest profile
      lock_next = (next == S_LOCKED) && !fit_lost();
      if (usable && trk_status.reacquiring) begin
        if (m_state == S_SYNC && next == S_SYNC) reacquire_waits++;
        if (m_state == S_LOCKED && next == S_LOCKED) reacquire_kept++;
      end
      if (m_state == S_LOCKED && next == S_LOCKED) begin
        if (m_lock && !lock_next) fit_falls++;
        if (!m_lock && lock_next) fit_rises++;
      end
      if (m_state != S_LOCKED && next == S_LOCKED && !lock_next) fit_entries++;

      // interrupts, an event in the clearing cycle wins
      events = {
        stat_end,
        3'b000,
        vit_status.ber_done,
        outer_status.drop_pulse,
        m_lock && !lock_next,
        !m_lock && lock_next
      };
      for (int bit_index = 0; bit_index < 2; bit_index++) begin
        if (events[bit_index] && clear[bit_index]) lock_collisions++;
      end
      m_raw = (m_raw & ~clear) | events;

      if (next != m_state || flush_next) begin
        seen[m_state][next][cause]++;
      end
      // From a relock until LOCKED the tick count runs across LOOP, FILL and
      // SYNC. A relock that begins in SYNC counts from 0 at the dropout.
      relock_next = !flush_next && next inside {S_LOOP, S_FILL, S_SYNC} &&
          (m_relocking || next < m_state);
      if (relock_next && !m_relocking) relock_entries++;
      entry = (next != m_state) || flush_next;
      if (entry && !relock_next) m_ticks = 0;
      if (relock_next && !m_relocking && m_state == S_SYNC) begin
        m_ticks = 0;
        sync_relocks++;
      end
      if (entry) m_clocks = 0;
      m_relocking   = relock_next;
      m_acq_start   = next == S_CP_SEARCH && !flush_next && (m_state != S_CP_SEARCH || m_flush);
      m_agc_restart = agc_restart_next;
      m_previous    = m_state;
      if (!(next inside {S_AGC, S_CP_SEARCH})) m_clocks = 0;
      m_guard = m_flush ? GUARD_CYCLES : (m_guard > 0 ? m_guard - 1 : 0);
      m_flush = flush_next;
      m_state = next;
      m_lock  = lock_next;

      if (write_pending) begin
        unique case (write_offset)
          IRQ_ENABLE:  m_enable = write_data[7:0];
          LOCK_CFG: begin
            m_loop_wait  = write_data[LOCK_CFG_LOOP_WAIT_SHIFT+:3];
            m_need_frame = write_data[LOCK_CFG_NEED_FRAME_SHIFT];
          end
          STAT_CFG:    m_stat_symbols = write_data[15:0];
          TX_CFG:      m_auto_mode = write_data[TX_CFG_AUTO_MODE_SHIFT];
          TICK_CLOCKS: m_tick_clocks = write_data[19:0];
          TO_AGC:      m_timeout[S_AGC] = write_data[15:0];
          TO_CP:       m_timeout[S_CP_SEARCH] = write_data[15:0];
          TO_INT:      m_timeout[S_INT_SEARCH] = write_data[15:0];
          TO_LOOP:     m_timeout[S_LOOP] = write_data[15:0];
          TO_FILL:     m_timeout[S_FILL] = write_data[15:0];
          TO_SYNC:     m_timeout[S_SYNC] = write_data[15:0];
          default:     ;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int unsigned flip_range = 150;
  int unsigned tick_period = 37;
  bit          random_status = 1'b0;

  // Running totals grow at random, wrap, and return to 0 one or two clocks into
  // a flush as the units' counters do.
  int unsigned flush_clocks = 0;

  task automatic drive_totals();
    flush_clocks = flush ? flush_clocks + 1 : 0;
    if (flush_clocks == 1 + (cycle % 2)) begin
      vit_status.total_errors      = '0;
      vit_status.total_bits        = '0;
      outer_status.corrected_bytes = '0;
      outer_status.corrected_bits  = '0;
      outer_status.uncorrectable   = '0;
      outer_status.packet_count    = '0;
      outer_status.drop_count      = '0;
    end else if (!flush) begin
      vit_status.total_bits += 32'($urandom_range(3, 0));
      vit_status.total_errors += 32'($urandom_range(3, 0) == 0);
      outer_status.corrected_bytes += 32'($urandom_range(40, 0) == 0);
      outer_status.corrected_bits += 32'(($urandom_range(40, 0) == 0) ? 3 : 0);
      outer_status.uncorrectable += 32'($urandom_range(400, 0) == 0);
      outer_status.packet_count += 32'($urandom_range(20, 0) == 0);
      outer_status.drop_count += 32'($urandom_range(300, 0) == 0);
    end
  endtask

  task automatic drive_idle_status();
    fe_status    = '0;
    acq_status   = '0;
    fft_status   = '0;
    chest_status = '0;
    sdm_status   = '0;
    vit_status   = '0;
    outer_status = '0;
    tps_status   = '0;
    trk_status   = '0;
    meas_status  = '0;
  endtask

  initial begin
    drive_idle_status();
    symbol_tick = 1'b0;
    for (int port = 0; port < POS_PORTS; port++) pos_req[port] = '0;
    forever begin
      @(negedge clk);
      symbol_tick            = ($urandom_range(tick_period - 1, 0) == 0);
      acq_status.mode_change = 1'b0;
      vit_status.ber_done    = random_status && ($urandom_range(500, 0) == 0);
      drive_totals();
      outer_status.drop_pulse = random_status && ($urandom_range(500, 0) == 0);
      if (random_status) begin
        if ($urandom_range(flip_range, 0) == 0) fe_status.agc_lock = !fe_status.agc_lock;
        if ($urandom_range(flip_range, 0) == 0) acq_status.found = !acq_status.found;
        if ($urandom_range(flip_range, 0) == 0) acq_status.int_done = !acq_status.int_done;
        if ($urandom_range(8 * flip_range, 0) == 0) acq_status.int_fail = !acq_status.int_fail;
        if ($urandom_range(flip_range, 0) == 0) begin
          chest_status.pilot_phase_ok = !chest_status.pilot_phase_ok;
        end
        if ($urandom_range(4 * flip_range, 0) == 0) begin
          chest_status.pilot_phase_fail = !chest_status.pilot_phase_fail;
        end
        if ($urandom_range(flip_range, 0) == 0) chest_status.est_valid = !chest_status.est_valid;
        if ($urandom_range(flip_range, 0) == 0) outer_status.delivering = !outer_status.delivering;
        if ($urandom_range(flip_range, 0) == 0) outer_status.sync = !outer_status.sync;
        acq_status.mode_change = ($urandom_range(20 * flip_range, 0) == 0);
        if ($urandom_range(2 * flip_range, 0) == 0) trk_status.car_lock = !trk_status.car_lock;
        if ($urandom_range(2 * flip_range, 0) == 0) trk_status.sam_lock = !trk_status.sam_lock;
        if ($urandom_range(2 * flip_range, 0) == 0) trk_status.tim_lock = !trk_status.tim_lock;
        if ($urandom_range(flip_range / 4, 0) == 0) trk_status.tim_fit = !trk_status.tim_fit;
        if ($urandom_range(flip_range / 2, 0) == 0) begin
          trk_status.reacquiring = !trk_status.reacquiring;
        end
        if ($urandom_range(2 * flip_range, 0) == 0) tps_status.frame_sync = !tps_status.frame_sync;
        if ($urandom_range(6 * flip_range, 0) == 0) begin
          tps_status.phase_mismatch = !tps_status.phase_mismatch;
        end
      end
    end
  end

  // LOCK_CFG.loop_wait resets to all three loops
  task automatic drive_loops_locked();
    trk_status.car_lock = 1'b1;
    trk_status.sam_lock = 1'b1;
    trk_status.tim_lock = 1'b1;
    trk_status.tim_fit  = 1'b1;
  endtask

  task automatic write_reg(input int unsigned offset, input logic [31:0] data);
    logic error;
    apb.write(18'(offset), data, 4'hF, error);
    if (error) begin
      $error("write %h = %h answered PSLVERR", offset, data);
      errors++;
    end
  endtask

  task automatic read_reg(input int unsigned offset);
    logic [31:0] data;
    logic        error;
    apb.read(18'(offset), data, error);
  endtask

  task automatic wait_state(input state_e state, input int unsigned limit);
    int unsigned waited = 0;
    while (m_state != state && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (m_state != state) begin
      $error("state %0d not reached, at %0d", state, m_state);
      errors++;
    end
  endtask

  // directed walk through every step, with relock from each
  task automatic directed_walk();
    @(negedge clk);
    drive_idle_status();
    drive_loops_locked();
    write_reg(TO_AGC, 1000);
    write_reg(TO_CP, 1000);
    write_reg(TO_INT, 1000);
    write_reg(TO_LOOP, 1000);
    write_reg(TO_FILL, 1000);
    write_reg(TO_SYNC, 1000);
    write_reg(TICK_CLOCKS, 50);
    write_reg(IRQ_ENABLE, 32'h7F);
    write_reg(CTRL, 32'h4);
    wait_state(S_AGC, 20);
    @(negedge clk) fe_status.agc_lock = 1'b1;
    wait_state(S_CP_SEARCH, 20);
    @(negedge clk) acq_status.found = 1'b1;
    wait_state(S_INT_SEARCH, 20);
    @(negedge clk) acq_status.int_done = 1'b1;
    wait_state(S_LOOP, 20);
    @(negedge clk) chest_status.pilot_phase_ok = 1'b1;
    wait_state(S_FILL, 20);
    @(negedge clk) chest_status.est_valid = 1'b1;
    wait_state(S_SYNC, 20);

    // lock gained in the same cycle as a W1C of it
    fork
      write_reg(IRQ_STATUS, 32'h3);
      begin
        @(posedge clk iff (psel && !penable));
        @(negedge clk) outer_status.sync = 1'b1;
        outer_status.delivering = 1'b1;
      end
    join
    wait_state(S_LOCKED, 20);
    read_reg(IRQ_RAW);

    // relock to each step and back
    @(negedge clk) outer_status.sync = 1'b0;
    outer_status.delivering = 1'b0;
    wait_state(S_SYNC, 20);
    @(negedge clk) outer_status.sync = 1'b1;
    outer_status.delivering = 1'b1;
    wait_state(S_LOCKED, 20);
    @(negedge clk) chest_status.est_valid = 1'b0;
    wait_state(S_FILL, 20);
    @(negedge clk) chest_status.est_valid = 1'b1;
    wait_state(S_LOCKED, 20);
    @(negedge clk) chest_status.pilot_phase_fail = 1'b1;
    wait_state(S_LOOP, 20);
    @(negedge clk) chest_status.pilot_phase_fail = 1'b0;
    wait_state(S_LOCKED, 20);
    read_reg(IRQ_RAW);
    write_reg(IRQ_STATUS, 32'h7F);

    // retune, mode change, soft reset and disable from LOCKED
    write_reg(CTRL, 32'h6);
    wait_state(S_LOCKED, 40);
    write_reg(TX_CFG, 32'h0100_0030);
    @(negedge clk) acq_status.mode_change = 1'b1;
    @(negedge clk) acq_status.mode_change = 1'b0;
    wait_state(S_LOCKED, 40);
    read_reg(RESTART_COUNT);
    write_reg(CTRL, 32'h5);
    repeat (10) @(negedge clk);
    write_reg(CTRL, 32'h4);
    wait_state(S_LOCKED, 40);
    write_reg(CTRL, 32'h0);
    wait_state(S_IDLE, 20);
    write_reg(CTRL, 32'h2);
    read_reg(LOCK_STATE);
    read_reg(IRQ_STATUS);

    // timeouts in every step
    write_reg(TICK_CLOCKS, 7);
    for (int step = S_AGC; step <= S_SYNC; step++) begin
      @(negedge clk);
      drive_idle_status();
      drive_loops_locked();
      fe_status.agc_lock = (step > S_AGC);
      acq_status.found = (step > S_CP_SEARCH);
      acq_status.int_done = (step > S_INT_SEARCH);
      chest_status.pilot_phase_ok = (step > S_LOOP);
      chest_status.est_valid = (step > S_FILL);
      write_reg(TO_AGC + 4 * (step - S_AGC), 3);
      write_reg(CTRL, 32'h4);
      wait_state(state_e'(step), 100);
      repeat (4 * 7 + 6 * tick_period * 3) @(negedge clk);
      write_reg(CTRL, 32'h0);
      write_reg(TO_AGC + 4 * (step - S_AGC), 1000);
    end
    read_reg(RESTART_COUNT);

    loop_and_frame_walk();
    timing_fit_walk();
    relock_cycle_walk();
    sync_relock_walk();
    read_reg(RESTART_COUNT);
  endtask

  // LOOP waits for the selected loop lock detectors, SYNC for frame sync
  task automatic loop_and_frame_walk();
    @(negedge clk);
    drive_idle_status();
    write_reg(TICK_CLOCKS, 50);
    for (int step = 0; step < 6; step++) write_reg(TO_AGC + 4 * step, 1000);
    write_reg(LOCK_CFG, 32'h71);
    fe_status.agc_lock = 1'b1;
    acq_status.found = 1'b1;
    acq_status.int_done = 1'b1;
    chest_status.pilot_phase_ok = 1'b1;
    chest_status.est_valid = 1'b1;
    outer_status.sync = 1'b1;
    outer_status.delivering = 1'b1;
    trk_status.tim_fit = 1'b1;
    write_reg(CTRL, 32'h4);
    wait_state(S_LOOP, 40);
    for (int loop = 0; loop < 3; loop++) begin
      repeat (30) @(negedge clk);
      if (m_state != S_LOOP) begin
        $error("left LOOP with loop lock detectors %b", {trk_status.tim_lock, trk_status.sam_lock,
                                                         trk_status.car_lock});
        errors++;
      end
      if (loop == 0) trk_status.car_lock = 1'b1;
      else if (loop == 1) trk_status.sam_lock = 1'b1;
      else trk_status.tim_lock = 1'b1;
    end
    wait_state(S_SYNC, 40);
    repeat (30) @(negedge clk);
    tps_status.frame_sync = 1'b1;
    wait_state(S_LOCKED, 40);

    // each loss of the carrier or sampling loop returns to LOOP
    for (int loop = 0; loop < 2; loop++) begin
      @(negedge clk);
      if (loop == 0) trk_status.car_lock = 1'b0;
      else trk_status.sam_lock = 1'b0;
      wait_state(S_LOOP, 20);
      @(negedge clk);
      trk_status.car_lock = 1'b1;
      trk_status.sam_lock = 1'b1;
      trk_status.tim_lock = 1'b1;
      wait_state(S_LOCKED, 20);
    end
    @(negedge clk) tps_status.frame_sync = 1'b0;
    wait_state(S_SYNC, 20);
    @(negedge clk) tps_status.frame_sync = 1'b1;
    wait_state(S_LOCKED, 20);
    @(negedge clk) tps_status.phase_mismatch = 1'b1;
    wait_state(S_LOOP, 20);
    @(negedge clk) tps_status.phase_mismatch = 1'b0;
    wait_state(S_LOCKED, 20);

    // a mismatch without frame sync is ignored
    write_reg(LOCK_CFG, 32'h70);
    @(negedge clk) tps_status.frame_sync = 1'b0;
    tps_status.phase_mismatch = 1'b1;
    repeat (30) @(negedge clk);
    if (m_state != S_LOCKED) begin
      $error("left LOCKED on a mismatch without frame sync");
      errors++;
    end
    write_reg(CTRL, 32'h0);
    write_reg(LOCK_CFG, 32'h0);
  endtask

  task automatic read_value(input int unsigned offset, output logic [31:0] data);
    logic error;
    apb.read(18'(offset), data, error);
  endtask

  // Checks o_lock, the state and the raw lock interrupts one clock after a
  // status change, apart from the model.
  task automatic expect_after_clock(input bit lock_expected, input state_e state_expected,
                                    input string what);
    @(posedge clk);
    #1;
    if (lock !== lock_expected || dut.u_lock.o_state !== 3'(state_expected)) begin
      $error("%s: o_lock %b state %0d, expected %b and %0d", what, lock, dut.u_lock.o_state,
             lock_expected, state_expected);
      errors++;
    end
  endtask

  task automatic expect_raw(input logic [1:0] raw_expected, input string what);
    logic [31:0] data;
    read_value(IRQ_RAW, data);
    if (data[1:0] !== raw_expected) begin
      $error("%s: lock interrupts %b, expected %b", what, data[1:0], raw_expected);
      errors++;
    end
    write_reg(IRQ_STATUS, 32'h3);
  endtask

  task automatic expect_stay(input state_e state_expected, input bit lock_expected,
                             input int unsigned cycles, input string what);
    repeat (cycles) begin
      @(negedge clk);
      if (dut.u_lock.o_state !== 3'(state_expected) || lock !== lock_expected) begin
        $error("%s: state %0d o_lock %b, expected %0d and %b", what, dut.u_lock.o_state, lock,
               state_expected, lock_expected);
        errors++;
        break;
      end
    end
  endtask

  // The fit of the latest profile gates o_lock in LOCKED and relocks nothing.
  // Timing lock and fit fall in FILL and SYNC without a relock, LOCKED is
  // entered with o_lock low, and o_lock and its interrupts follow the fit.
  task automatic timing_fit_walk();
    int unsigned restarts_before;
    int unsigned waited;
    @(negedge clk);
    drive_idle_status();
    drive_loops_locked();
    write_reg(TICK_CLOCKS, 50);
    for (int step = 0; step < 6; step++) write_reg(TO_AGC + 4 * step, 1000);
    write_reg(LOCK_CFG, 32'h70);
    write_reg(IRQ_ENABLE, 32'h3);
    fe_status.agc_lock = 1'b1;
    acq_status.found = 1'b1;
    acq_status.int_done = 1'b1;
    chest_status.pilot_phase_ok = 1'b1;
    write_reg(CTRL, 32'h4);
    wait_state(S_FILL, 100);
    @(negedge clk);
    trk_status.tim_fit  = 1'b0;
    trk_status.tim_lock = 1'b0;
    expect_stay(S_FILL, 1'b0, 8 * tick_period, "timing lost in FILL");
    chest_status.est_valid = 1'b1;
    wait_state(S_SYNC, 20);
    expect_stay(S_SYNC, 1'b0, 8 * tick_period, "timing lost in SYNC");
    write_reg(IRQ_STATUS, 32'h3);
    @(negedge clk);
    outer_status.sync = 1'b1;
    outer_status.delivering = 1'b1;
    expect_after_clock(1'b0, S_LOCKED, "LOCKED entered on a misfit");
    expect_stay(S_LOCKED, 1'b0, 4 * tick_period, "misfit in LOCKED");
    expect_raw(2'b00, "LOCKED entered on a misfit");

    // the fit alone moves o_lock, one clock after the status
    @(negedge clk) trk_status.tim_fit = 1'b1;
    expect_after_clock(1'b1, S_LOCKED, "fit regained");
    expect_raw(2'b01, "fit regained");
    @(negedge clk) trk_status.tim_fit = 1'b0;
    expect_after_clock(1'b0, S_LOCKED, "fit lost");
    expect_stay(S_LOCKED, 1'b0, 2 * tick_period, "fit lost");
    expect_raw(2'b10, "fit lost");
    @(negedge clk) trk_status.tim_fit = 1'b1;
    expect_after_clock(1'b1, S_LOCKED, "fit back");
    expect_raw(2'b01, "fit back");

    // timing lock alone leaves LOCKED and o_lock alone
    @(negedge clk) trk_status.tim_lock = 1'b1;
    repeat (2 * tick_period) @(negedge clk);
    trk_status.tim_lock = 1'b0;
    expect_stay(S_LOCKED, 1'b1, 4 * tick_period, "timing lock lost with the fit held");

    // loop_wait bit 2 clear ignores the fit
    @(negedge clk) trk_status.tim_fit = 1'b0;
    expect_after_clock(1'b0, S_LOCKED, "fit lost before loop_wait cleared");
    write_reg(LOCK_CFG, 32'h30);
    expect_stay(S_LOCKED, 1'b1, 2 * tick_period, "fit ignored with loop_wait bit 2 clear");
    write_reg(LOCK_CFG, 32'h70);
    expect_stay(S_LOCKED, 1'b0, 2 * tick_period, "fit judged again");
    write_reg(IRQ_STATUS, 32'h3);

    // fit, timing lock, the estimate and the outer decoder at random, against
    // the model, with loop_wait bit 2 written now and then
    for (int step = 0; step < 3000; step++) begin
      @(negedge clk);
      if ($urandom_range(15, 0) == 0) trk_status.tim_fit = !trk_status.tim_fit;
      if ($urandom_range(30, 0) == 0) trk_status.tim_lock = !trk_status.tim_lock;
      if ($urandom_range(200, 0) == 0) chest_status.est_valid = !chest_status.est_valid;
      if ($urandom_range(200, 0) == 0) begin
        outer_status.sync = !outer_status.sync;
        outer_status.delivering = outer_status.sync;
      end
      if ($urandom_range(500, 0) == 0) write_reg(LOCK_CFG, $urandom_range(1, 0) ? 32'h70 : 32'h30);
    end
    @(negedge clk);
    chest_status.est_valid = 1'b1;
    outer_status.sync = 1'b1;
    outer_status.delivering = 1'b1;
    trk_status.tim_fit = 1'b0;
    write_reg(LOCK_CFG, 32'h70);
    wait_state(S_LOCKED, 20);
    write_reg(IRQ_STATUS, 32'h3);

    // a fit lost for good holds LOCKED with o_lock low until the outer
    // decoder loses sync, and then SYNC times out
    write_reg(TO_SYNC, 5);
    expect_stay(S_LOCKED, 1'b0, 20 * tick_period, "long misfit");
    restarts_before = dut.u_lock.o_restart_count;
    @(negedge clk);
    outer_status.sync = 1'b0;
    outer_status.delivering = 1'b0;
    expect_after_clock(1'b0, S_SYNC, "outer sync lost during a misfit");
    expect_raw(2'b00, "outer sync lost during a misfit");
    waited = 0;
    while (dut.u_lock.o_restart_count == restarts_before && waited < 40 * tick_period) begin
      @(negedge clk);
      waited++;
    end
    if (dut.u_lock.o_state !== 3'(S_AGC) || dut.u_lock.o_restart_count != restarts_before + 1) begin
      $error("no restart on TO_SYNC after a long misfit, state %0d", dut.u_lock.o_state);
      errors++;
    end
    $display("METRIC ctrl_lock misfit_sync_restart_cycles=%0d", waited);
    write_reg(CTRL, 32'h0);
    write_reg(TO_SYNC, 1000);
  endtask

  // A detector that keeps dropping out cycles LOOP and FILL, and the relock
  // count must still reach TO_LOOP and restart
  task automatic relock_cycle_walk();
    int unsigned restarts_before;
    int unsigned waited;
    @(negedge clk);
    drive_idle_status();
    drive_loops_locked();
    write_reg(TICK_CLOCKS, 50);
    for (int step = 0; step < 6; step++) write_reg(TO_AGC + 4 * step, 1000);
    write_reg(TO_LOOP, 6);
    write_reg(TO_FILL, 6);
    write_reg(LOCK_CFG, 32'h70);
    fe_status.agc_lock = 1'b1;
    acq_status.found = 1'b1;
    acq_status.int_done = 1'b1;
    chest_status.pilot_phase_ok = 1'b1;
    outer_status.sync = 1'b1;
    outer_status.delivering = 1'b1;
    write_reg(CTRL, 32'h4);
    wait_state(S_FILL, 100);
    @(negedge clk) chest_status.est_valid = 1'b1;
    wait_state(S_LOCKED, 40);
    // watch the design's own state and count, so the check stands apart from the model
    if (dut.u_lock.o_state !== 3'(S_LOCKED)) begin
      $error("relock walk starts in state %0d", dut.u_lock.o_state);
      errors++;
    end
    restarts_before = dut.u_lock.o_restart_count;
    waited = 0;
    while (dut.u_lock.o_restart_count == restarts_before && waited < 40 * tick_period) begin
      @(negedge clk);
      waited++;
      if (waited % 12 == 0) begin
        chest_status.est_valid = 1'b0;
        trk_status.car_lock = !trk_status.car_lock;
      end
    end
    if (dut.u_lock.o_state !== 3'(S_AGC) || dut.u_lock.o_restart_count != restarts_before + 1) begin
      $error("no restart after %0d cycles of relock cycling, state %0d", waited,
             dut.u_lock.o_state);
      errors++;
    end
    $display("METRIC ctrl_lock relock_restart_cycles=%0d", waited);
    write_reg(CTRL, 32'h0);
    write_reg(TO_LOOP, 1000);
    write_reg(TO_FILL, 1000);
  endtask

  // A dropout after SYNC has counted past TO_LOOP relocks from a count of 0,
  // and a second dropout in the same relock keeps that count
  task automatic sync_relock_walk();
    int unsigned restarts_before;
    int unsigned waited;
    @(negedge clk);
    drive_idle_status();
    drive_loops_locked();
    write_reg(TICK_CLOCKS, 50);
    for (int step = 0; step < 6; step++) write_reg(TO_AGC + 4 * step, 1000);
    write_reg(TO_LOOP, 6);
    write_reg(TO_FILL, 6);
    write_reg(LOCK_CFG, 32'h71);
    fe_status.agc_lock = 1'b1;
    acq_status.found = 1'b1;
    acq_status.int_done = 1'b1;
    chest_status.pilot_phase_ok = 1'b1;
    chest_status.est_valid = 1'b1;
    outer_status.sync = 1'b1;
    outer_status.delivering = 1'b1;
    write_reg(CTRL, 32'h4);
    wait_state(S_SYNC, 100);
    waited = 0;
    while (dut.u_lock.tick_count_r < 10 && waited < 40 * tick_period) begin
      @(negedge clk);
      waited++;
    end
    restarts_before = dut.u_lock.o_restart_count;
    trk_status.car_lock = 1'b0;
    wait_state(S_LOOP, 20);
    waited = 0;
    while (dut.u_lock.tick_count_r < 4 && waited < 40 * tick_period) begin
      @(negedge clk);
      waited++;
    end
    if (dut.u_lock.o_state !== 3'(S_LOOP) || dut.u_lock.o_restart_count != restarts_before) begin
      $error("relock from SYNC left LOOP or restarted, state %0d", dut.u_lock.o_state);
      errors++;
    end
    trk_status.car_lock = 1'b1;
    wait_state(S_SYNC, 20);
    @(negedge clk) trk_status.car_lock = 1'b0;
    waited = 0;
    while (dut.u_lock.o_restart_count == restarts_before && waited < 40 * tick_period) begin
      @(negedge clk);
      waited++;
    end
    if (dut.u_lock.o_state !== 3'(S_AGC) || dut.u_lock.o_restart_count != restarts_before + 1) begin
      $error("no restart on TO_LOOP after a second dropout, state %0d", dut.u_lock.o_state);
      errors++;
    end
    $display("METRIC ctrl_lock sync_relock_restart_cycles=%0d", waited);
    write_reg(CTRL, 32'h0);
    write_reg(LOCK_CFG, 32'h0);
    write_reg(TO_LOOP, 1000);
    write_reg(TO_FILL, 1000);
  endtask

  // random firmware activity
  task automatic random_firmware(input int unsigned cycles);
    int unsigned start;
    start = cycle;
    while (cycle - start < cycles) begin
      int unsigned choice;
      repeat ($urandom_range(400, 20)) @(negedge clk);
      choice = $urandom_range(99, 0);
      if (choice < 10) write_reg(CTRL, 32'h6);
      else if (choice < 14) write_reg(CTRL, 32'h5);
      else if (choice < 24) write_reg(CTRL, 32'h4);
      else if (choice < 28) write_reg(CTRL, 32'h0);
      else if (choice < 40) write_reg(IRQ_STATUS, $urandom);
      else if (choice < 46) write_reg(IRQ_ENABLE, $urandom);
      else if (choice < 48) write_reg(TX_CFG, $urandom_range(1, 0) << TX_CFG_AUTO_MODE_SHIFT);
      else if (choice < 50) write_reg(LOCK_CFG, $urandom);
      else if (choice < 54) write_reg(TICK_CLOCKS, $urandom_range(300, 1));
      else if (choice < 56) write_reg(STAT_CFG, $urandom_range(40, 1));
      else if (choice < 68) begin
        write_reg(TO_AGC + 4 * $urandom_range(5, 0), $urandom_range(12, 1));
      end else begin
        int unsigned reads[12] = '{
            LOCK_STATE,
            RESTART_COUNT,
            IRQ_RAW,
            IRQ_STATUS,
            CTRL,
            STAT_BER_ERRORS,
            STAT_BER_BITS,
            STAT_RS_BYTES,
            STAT_RS_BITS,
            STAT_UNCORRECTABLE,
            STAT_PACKETS,
            STAT_DROPS
        };
        read_reg(reads[$urandom_range(11, 0)]);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    directed_walk();

    // random status and firmware, with a reset in the middle
    @(negedge clk);
    drive_idle_status();
    random_status = 1'b1;
    vit_status.total_bits = 32'hFFFF_F000;
    write_reg(CTRL, 32'h4);
    random_firmware(RANDOM_CYCLES / 2);
    @(negedge clk) rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    write_reg(CTRL, 32'h4);
    random_firmware(RANDOM_CYCLES / 2);
    random_status = 1'b0;
    repeat (10) @(negedge clk);

    // coverage of the transition table
    check_seen(S_IDLE, S_AGC, C_ENABLE);
    check_seen(S_AGC, S_CP_SEARCH, C_PROGRESS);
    check_seen(S_CP_SEARCH, S_INT_SEARCH, C_PROGRESS);
    check_seen(S_INT_SEARCH, S_AGC, C_INT_FAIL);
    check_seen(S_INT_SEARCH, S_LOOP, C_PROGRESS);
    check_seen(S_LOOP, S_FILL, C_PROGRESS);
    check_seen(S_FILL, S_LOOP, C_RELOCK);
    check_seen(S_FILL, S_SYNC, C_PROGRESS);
    check_seen(S_SYNC, S_LOOP, C_RELOCK);
    check_seen(S_SYNC, S_FILL, C_RELOCK);
    check_seen(S_SYNC, S_LOCKED, C_PROGRESS);
    check_seen(S_LOCKED, S_LOOP, C_RELOCK);
    check_seen(S_LOCKED, S_FILL, C_RELOCK);
    check_seen(S_LOCKED, S_SYNC, C_RELOCK);
    check_seen(S_LOCKED, S_CP_SEARCH, C_RETUNE);
    check_seen(S_LOCKED, S_CP_SEARCH, C_MODE_CHANGE);
    check_seen(S_CP_SEARCH, S_CP_SEARCH, C_RETUNE);
    check_seen(S_IDLE, S_AGC, C_RETUNE);
    check_seen(S_LOCKED, S_IDLE, C_SOFT_RESET);
    check_seen(S_LOCKED, S_IDLE, C_DISABLE);
    check_seen(S_AGC, S_AGC, C_TIMEOUT);
    check_seen(S_CP_SEARCH, S_AGC, C_TIMEOUT);
    check_seen(S_INT_SEARCH, S_AGC, C_TIMEOUT);
    check_seen(S_LOOP, S_AGC, C_TIMEOUT);
    check_seen(S_FILL, S_AGC, C_TIMEOUT);
    check_seen(S_SYNC, S_AGC, C_TIMEOUT);
    check_seen(S_IDLE, S_IDLE, C_DISABLE);
    check_seen(S_FILL, S_LOOP, C_LOOP_LOST);
    check_seen(S_SYNC, S_LOOP, C_LOOP_LOST);
    check_seen(S_LOCKED, S_LOOP, C_LOOP_LOST);
    check_seen(S_LOCKED, S_LOOP, C_MISMATCH);
    check_seen(S_LOCKED, S_SYNC, C_FRAME_LOST);
    if (relock_timeouts < 5) begin
      $error("only %0d timeouts while relocking", relock_timeouts);
      errors++;
    end
    if (lock_collisions == 0) begin
      $error("no W1C in the same cycle as a lock event");
      errors++;
    end
    if (stat_busy_windows < 20 || stat_reads < 100) begin
      $error("statistics stimulus weak: %0d windows with counts, %0d reads", stat_busy_windows,
             stat_reads);
      errors++;
    end
    $display("METRIC ctrl_lock cycles=%0d restarts_model=%0d transfers=%0d collisions=%0d", cycle,
             m_restarts, apb.transfers, lock_collisions);
    $display("METRIC ctrl_lock stat_windows=%0d busy=%0d stat_reads=%0d", stat_windows,
             stat_busy_windows, stat_reads);
    if (sync_relocks == 0) begin
      $error("no relock began in SYNC");
      errors++;
    end
    if (fit_falls < 5 || fit_rises < 5 || fit_entries < 5) begin
      $error("fit stimulus weak: %0d falls and %0d rises in LOCKED, %0d entries on a misfit",
             fit_falls, fit_rises, fit_entries);
      errors++;
    end
    $display("METRIC ctrl_lock fit_falls=%0d fit_rises=%0d fit_entries=%0d", fit_falls, fit_rises,
             fit_entries);
    if (reacquire_waits == 0 || reacquire_kept == 0) begin
      $error("re-acquisition stimulus weak: %0d clocks held in SYNC, %0d kept in LOCKED",
             reacquire_waits, reacquire_kept);
      errors++;
    end
    $display("METRIC ctrl_lock reacquire_waits=%0d reacquire_kept=%0d", reacquire_waits,
             reacquire_kept);
    $display("METRIC ctrl_lock relocks=%0d relock_timeouts=%0d sync_relocks=%0d", relock_entries,
             relock_timeouts, sync_relocks);
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

  task automatic check_seen(input state_e from, input state_e to, input cause_e cause);
    if (seen[from][to][cause] == 0) begin
      $error("transition %0d to %0d by cause %0d never seen", from, to, cause);
      errors++;
    end
  endtask

endmodule
