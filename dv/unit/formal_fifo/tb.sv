// =============================================================================
// tb.sv : cdm_fifo proof properties as concurrent assertions
// =============================================================================

module tb;

  localparam int unsigned WIDTH = 4;
  localparam int unsigned DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned CYCLES = 40000;
  localparam int unsigned WATCHDOG = 50000;
  localparam logic [1:0] TAG_IDLE = 2'd0;
  localparam logic [1:0] TAG_HELD = 2'd1;
  localparam logic [1:0] TAG_DONE = 2'd2;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic               flush;
  logic               push;
  logic [  WIDTH-1:0] wdata;
  logic               full;
  logic               pop;
  logic [  WIDTH-1:0] rdata;
  logic               empty;
  logic [COUNT_W-1:0] count;

  cdm_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_flush(flush),
      .i_push (push),
      .i_wdata(wdata),
      .o_full (full),
      .i_pop  (pop),
      .o_rdata(rdata),
      .o_empty(empty),
      .o_count(count)
  );

  // ---------------------------------------------------------------------------
  // Occupancy model and tagged pair
  // ---------------------------------------------------------------------------
  logic               run;
  logic               tag_first;
  logic               tag_second;
  logic [COUNT_W-1:0] model_count_r;
  logic [        1:0] first_state_r;
  logic [COUNT_W-1:0] first_ahead_r;
  logic [  WIDTH-1:0] first_value_r;
  logic [        1:0] second_state_r;
  logic [COUNT_W-1:0] second_ahead_r;
  logic [  WIDTH-1:0] second_value_r;
  logic [COUNT_W-1:0] ahead_of_push;
  logic               take_first;
  logic               take_second;
  logic               first_out;
  logic               second_out;
  logic               rearm;

  assign run = rst_n && !flush;
  assign ahead_of_push = model_count_r - COUNT_W'(pop);
  assign take_first = run && push && tag_first && (first_state_r == TAG_IDLE);
  assign take_second   = run && push && tag_second && (first_state_r == TAG_HELD) &&
      (second_state_r == TAG_IDLE);
  assign first_out = run && pop && (first_state_r == TAG_HELD) && (first_ahead_r == '0);
  assign second_out = run && pop && (second_state_r == TAG_HELD) && (second_ahead_r == '0);
  assign rearm = (first_state_r == TAG_DONE) && (second_state_r != TAG_HELD);

  always_ff @(posedge clk) begin
    if (!run) begin
      model_count_r <= '0;
    end else begin
      model_count_r <= model_count_r + COUNT_W'(push) - COUNT_W'(pop);
    end

    if (!run || rearm) begin
      first_state_r  <= TAG_IDLE;
      second_state_r <= TAG_IDLE;
    end else begin
      if (take_first) begin
        first_state_r <= TAG_HELD;
        first_ahead_r <= ahead_of_push;
        first_value_r <= wdata;
      end else if (first_out) begin
        first_state_r <= TAG_DONE;
      end else if (pop && (first_state_r == TAG_HELD)) begin
        first_ahead_r <= first_ahead_r - 1'b1;
      end

      if (take_second) begin
        second_state_r <= TAG_HELD;
        second_ahead_r <= ahead_of_push;
        second_value_r <= wdata;
      end else if (second_out) begin
        second_state_r <= TAG_DONE;
      end else if (pop && (second_state_r == TAG_HELD)) begin
        second_ahead_r <= second_ahead_r - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  int unsigned failures = 0;
  int unsigned pairs = 0;
  int unsigned flushes = 0;
  int unsigned fulls = 0;
  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
    end
  end

  initial begin
    rst_n      = 1'b0;
    flush      = 1'b0;
    push       = 1'b0;
    pop        = 1'b0;
    wdata      = '0;
    tag_first  = 1'b0;
    tag_second = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned step = 0; step < CYCLES; step++) begin
      @(negedge clk);
      rst_n = !(step == CYCLES / 2);
      flush = ($urandom_range(0, 199) == 0);
      push = (32'(model_count_r) < DEPTH) && ($urandom_range(0, 99) < ((step / 500) % 2 ? 75 : 35));
      pop = (model_count_r != '0) && ($urandom_range(0, 99) < 50);
      wdata = WIDTH'($urandom);
      tag_first = ($urandom_range(0, 3) == 0);
      tag_second = ($urandom_range(0, 2) == 0);
      if (flush) flushes++;
      if (full) fulls++;
      if (second_out) pairs++;
    end

    if (pairs < 1000 || flushes < 100 || fulls < 1000) begin
      $error("stimulus too weak: %0d pairs, %0d flushes, %0d full cycles", pairs, flushes, fulls);
      failures++;
    end
    if (failures == 0) $display("TEST PASSED");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == model_count_r)
  else begin
    failures++;
    $error("count %0d, model %0d", $sampled(count), $sampled(model_count_r));
  end

  a_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
      (empty == (model_count_r == '0)) && (full == (32'(model_count_r) == DEPTH)))
  else begin
    failures++;
    $error("flags empty %0b full %0b at model count %0d", $sampled(empty), $sampled(full),
           $sampled(model_count_r));
  end

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> empty && (count == '0))
  else begin
    failures++;
    $error("not empty after a flush");
  end

  a_first_once :
  assert property (@(posedge clk) disable iff (!rst_n) first_out |-> rdata == first_value_r)
  else begin
    failures++;
    $error("first tagged word read %h, pushed %h", $sampled(rdata), $sampled(first_value_r));
  end

  a_second_once :
  assert property (@(posedge clk) disable iff (!rst_n) second_out |-> rdata == second_value_r)
  else begin
    failures++;
    $error("second tagged word read %h, pushed %h", $sampled(rdata), $sampled(second_value_r));
  end

  a_pair_order :
  assert property (@(posedge clk) disable iff (!rst_n) second_out |-> first_state_r == TAG_DONE)
  else begin
    failures++;
    $error("tagged pair left out of order");
  end

endmodule
