// =============================================================================
// cdm_fifo_prove.sv : proof harness for cdm_fifo
// =============================================================================

module cdm_fifo_prove #(
    parameter int unsigned WIDTH   = 4,
    parameter int unsigned DEPTH   = 4,
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_flush,
    input logic             i_push,
    input logic [WIDTH-1:0] i_wdata,
    input logic             i_pop,
    input logic             i_tag_first,
    input logic             i_tag_second
);

  localparam logic [1:0] TAG_IDLE = 2'd0;
  localparam logic [1:0] TAG_HELD = 2'd1;
  localparam logic [1:0] TAG_DONE = 2'd2;

  // ---------------------------------------------------------------------------
  // Design under proof
  // ---------------------------------------------------------------------------
  logic               full;
  logic [  WIDTH-1:0] rdata;
  logic               empty;
  logic [COUNT_W-1:0] count;

  cdm_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(i_flush),
      .i_push (i_push),
      .i_wdata(i_wdata),
      .o_full (full),
      .i_pop  (i_pop),
      .o_rdata(rdata),
      .o_empty(empty),
      .o_count(count)
  );

  // ---------------------------------------------------------------------------
  // Occupancy model
  // ---------------------------------------------------------------------------
  logic               init_r = 1'b1;
  logic               run;
  logic [COUNT_W-1:0] model_count_r;
  logic               flushed_r;

  assign run = i_rst_n && !i_flush;

  always_ff @(posedge i_clk) begin
    init_r    <= 1'b0;
    flushed_r <= i_rst_n && i_flush;
    if (!run) begin
      model_count_r <= '0;
    end else begin
      model_count_r <= model_count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Tagged pair
  // ---------------------------------------------------------------------------
  // Each tag follows the number of words ahead of its word, so the pop that
  // must return it is known without looking inside the FIFO.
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

  assign ahead_of_push = model_count_r - COUNT_W'(i_pop);
  assign take_first = run && i_push && i_tag_first && (first_state_r == TAG_IDLE);
  assign take_second   = run && i_push && i_tag_second && (first_state_r == TAG_HELD) &&
      (second_state_r == TAG_IDLE);
  assign first_out = run && i_pop && (first_state_r == TAG_HELD) && (first_ahead_r == '0);
  assign second_out = run && i_pop && (second_state_r == TAG_HELD) && (second_ahead_r == '0);
  assign rearm = (first_state_r == TAG_DONE) && (second_state_r != TAG_HELD);

  always_ff @(posedge i_clk) begin
    if (!run || rearm) begin
      first_state_r  <= TAG_IDLE;
      second_state_r <= TAG_IDLE;
    end else begin
      if (take_first) begin
        first_state_r <= TAG_HELD;
        first_ahead_r <= ahead_of_push;
        first_value_r <= i_wdata;
      end else if (first_out) begin
        first_state_r <= TAG_DONE;
      end else if (i_pop && (first_state_r == TAG_HELD)) begin
        first_ahead_r <= first_ahead_r - 1'b1;
      end

      if (take_second) begin
        second_state_r <= TAG_HELD;
        second_ahead_r <= ahead_of_push;
        second_value_r <= i_wdata;
      end else if (second_out) begin
        second_state_r <= TAG_DONE;
      end else if (i_pop && (second_state_r == TAG_HELD)) begin
        second_ahead_r <= second_ahead_r - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assumptions
  // ---------------------------------------------------------------------------
  // Reset first, then only legal pushes and pops
  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
    if (run && (32'(model_count_r) == DEPTH)) begin
      assume (!i_push);
    end
    if (run && (model_count_r == '0)) begin
      assume (!i_pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  always_comb begin
    if (!init_r) begin
      a_count : assert (count == model_count_r);
      a_empty : assert (empty == (model_count_r == '0));
      a_full : assert (full == (32'(model_count_r) == DEPTH));
      a_count_bound : assert (32'(count) <= DEPTH);
      a_flush_empties : assert (!flushed_r || (empty && (count == '0)));
      a_first_once : assert (!first_out || (rdata == first_value_r));
      a_second_once : assert (!second_out || (rdata == second_value_r));
      a_pair_order : assert (!second_out || (first_state_r == TAG_DONE));
    end
  end

  always_comb begin
    if (!init_r) begin
      c_pair_out : cover (second_out);
      c_full : cover (full && second_state_r == TAG_HELD);
    end
  end

endmodule
