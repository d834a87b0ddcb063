// =============================================================================
// test.svh : sink stalls that overflow the packet FIFO
// =============================================================================

// The sink holds tready low for 14 symbols, twice. At QPSK rate 7/8 about
// 24 packets arrive in that time, so the FIFO fills and later packets are
// dropped whole. Every delivered packet must be correct, the gaps in the
// stream must equal DROP_COUNT, and at least 16 packets must come out of
// each stall before the first gap.
class top_2k_fifo_overflow extends cdm_mode_test;
  localparam int unsigned STALL_SYMBOLS = 14;
  localparam int unsigned FIFO_PACKETS = 16;
  localparam int unsigned DRAIN_PACKETS = 24;
  localparam int unsigned DRAIN_SYMBOLS = 30;

  function new();
    super.new("top_2k_fifo_overflow");
    rate = RATE_7_8;
    min_packets = 24;
    extra_symbols = 2 * (STALL_SYMBOLS + DRAIN_SYMBOLS);
  endfunction

  local task automatic stall();
    int unsigned start = env.scoreboard.delivered;
    int unsigned drops = env.scoreboard.drop_positions.size();
    int unsigned held;
    logic [31:0] status;
    bit          done;

    $display("%s: sink stalls at symbol %.1f", name, env.symbols_now());
    env.sink.force_stall = 1'b1;
    repeat (STALL_SYMBOLS * env.symbol_clocks()) @(posedge pins.clk);
    env.sink.force_stall = 1'b0;
    more_packets(DRAIN_PACKETS, DRAIN_SYMBOLS, done);

    if (env.scoreboard.drop_positions.size() == drops) begin
      env.fail("no gap in the stream after the stall");
      return;
    end
    held = env.scoreboard.drop_positions[drops] - start - 1;
    $display("%s: %0d packets delivered after the stall before the first gap", name, held);
    if (held < FIFO_PACKETS) env.fail($sformatf("only %0d packets held in the FIFO", held));
    else coverage().fifo(FIFO_EVENT_FULL);

    env.firmware.read_register(IRQ_STATUS, status);
    if (!status[IRQ_STATUS_FIFO_DROP_SHIFT]) env.fail("IRQ_STATUS.fifo_drop clear after drops");
    if (pins.irq !== 1'b1) env.fail("o_irq low with fifo_drop pending");
    env.apb.write(IRQ_STATUS, IRQ_STATUS_FIFO_DROP_MASK);
    if (pins.irq !== 1'b0) env.fail("o_irq high in the cycle after fifo_drop was cleared");
  endtask

  task stimulus();
    env.scoreboard.drops_allowed = 1'b1;
    env.expect_drops = 1'b1;
    stall();
    stall();
  endtask
endclass
