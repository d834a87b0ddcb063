// =============================================================================
// cdm_fifo.sv : synchronous first-word fall-through FIFO
// =============================================================================

module cdm_fifo #(
    parameter int unsigned WIDTH   = 32,
    parameter int unsigned DEPTH   = 8,
    parameter int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_flush,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_wdata,
    output logic               o_full,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_rdata,
    output logic               o_empty,
    output logic [COUNT_W-1:0] o_count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // ---------------------------------------------------------------------------
  // Pointers and count
  // ---------------------------------------------------------------------------
  logic [  PTR_W-1:0] wr_ptr_r;
  logic [  PTR_W-1:0] wr_ptr_nxt;
  logic [  PTR_W-1:0] rd_ptr_r;
  logic [  PTR_W-1:0] rd_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic               push_ok;
  logic               pop_ok;
  logic [  WIDTH-1:0] mem_r      [DEPTH];

  assign push_ok = i_push && !o_full;
  assign pop_ok  = i_pop && !o_empty;

  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    count_nxt  = count_r;

    if (push_ok) begin
      wr_ptr_nxt = (32'(wr_ptr_r) == DEPTH - 1) ? '0 : wr_ptr_r + 1'b1;
    end
    if (pop_ok) begin
      rd_ptr_nxt = (32'(rd_ptr_r) == DEPTH - 1) ? '0 : rd_ptr_r + 1'b1;
    end
    if (push_ok && !pop_ok) begin
      count_nxt = count_r + 1'b1;
    end else if (pop_ok && !push_ok) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (push_ok) begin
      mem_r[wr_ptr_r] <= i_wdata;
    end
  end

  assign o_rdata = mem_r[rd_ptr_r];
  assign o_empty = (count_r == '0);
  assign o_full  = (32'(count_r) == DEPTH);
  assign o_count = count_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2 && DEPTH * WIDTH <= 4096)
    else $error("cdm_fifo: DEPTH must be 2 or more and the array at most 4096 bits");
  end

  property p_no_push_when_full;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) o_full |-> !i_push;
  endproperty
  a_no_push_when_full :
  assert property (p_no_push_when_full)
  else $error("cdm_fifo: push while full");

  property p_no_pop_when_empty;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) o_empty |-> !i_pop;
  endproperty
  a_no_pop_when_empty :
  assert property (p_no_pop_when_empty)
  else $error("cdm_fifo: pop while empty");

  property p_count_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH;
  endproperty
  a_count_bounded :
  assert property (p_count_bounded)
  else $error("cdm_fifo: count above depth");
`endif

endmodule
