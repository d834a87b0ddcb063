// =============================================================================
// tb.sv : cdm_fifo random push, pop and flush against a queue
// =============================================================================

module tb;

  localparam int unsigned WIDTH   = 16;
  localparam int unsigned DEPTH   = 8;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned CYCLES  = 20000;

  logic               clk;
  logic               rst_n;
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

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Stimulus and queue model
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] model[$];
  int unsigned      errors = 0;
  int unsigned      pops = 0;
  int unsigned      fulls = 0;

  initial begin
    rst_n = 1'b0;
    flush = 1'b0;
    push  = 1'b0;
    pop   = 1'b0;
    wdata = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      // drive on the falling edge, check on the rising edge
      @(negedge clk);
      flush = ($urandom_range(0, 999) == 0);
      push  = !full && ($urandom_range(0, 99) < ((cycle / 2000) % 2 ? 70 : 35));
      pop   = !empty && ($urandom_range(0, 99) < 50);
      wdata = WIDTH'($urandom);

      if (32'(count) != model.size()) begin
        $error("count %0d, model %0d", count, model.size());
        errors++;
      end
      if (empty != (model.size() == 0)) begin
        $error("empty flag wrong");
        errors++;
      end
      if (full != (model.size() == DEPTH)) begin
        $error("full flag wrong");
        errors++;
      end
      if (pop && rdata != model[0]) begin
        $error("read %h, expected %h", rdata, model[0]);
        errors++;
      end
      if (full) fulls++;

      @(posedge clk);
      if (flush) begin
        model.delete();
      end else begin
        if (pop) begin
          void'(model.pop_front());
          pops++;
        end
        if (push) model.push_back(wdata);
      end
    end

    if (pops < CYCLES / 4 || fulls == 0) begin
      $error("stimulus too weak: %0d pops, %0d full cycles", pops, fulls);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
