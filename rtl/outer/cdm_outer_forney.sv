// =============================================================================
// cdm_outer_forney.sv : Forney convolutional deinterleaver, I = 12, M = 17
// =============================================================================

module cdm_outer_forney
  import cdm_pkg::*;
  import cdm_outer_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_flush,
    input  logic               i_lock,
    input  logic               i_byte_valid,
    input  logic [        7:0] i_byte,
    input  logic               i_byte_first,
    input  logic               i_byte_erase,
    input  logic               i_lock_start,
    input  logic               i_move_start,
    input  logic [GROUP_W-1:0] i_group,
    input  logic               i_group_valid,
    output logic               o_valid,
    output logic [        7:0] o_byte,
    output logic               o_byte_erase,
    output logic               o_first,
    output logic               o_group_start,
    output logic               o_abort
);

  // Branch j delays by (11 - j) x 17 bytes. Branch 11 passes straight through.
  localparam int unsigned STORED_BRANCHES = FORNEY_BRANCHES - 1;

  // Output codeword n left the transmitter 11 packets before input packet n
  localparam int unsigned DELAY_PACKETS = FORNEY_DELAY / CODEWORD_BYTES;
  localparam logic [GROUP_W-1:0] GROUP_SHIFT =
      GROUP_W'(PACKETS_PER_GROUP - (DELAY_PACKETS % PACKETS_PER_GROUP));

  function automatic logic [FORNEY_ADDR_W-1:0] branch_base(input int unsigned branch);
    int unsigned base;
    base = 0;
    for (int unsigned j = 0; j < branch; j++) begin
      base = base + (FORNEY_BRANCHES - 1 - j) * FORNEY_DEPTH;
    end
    return FORNEY_ADDR_W'(base);
  endfunction

  function automatic logic [FORNEY_ADDR_W-1:0] branch_end(input int unsigned branch);
    return branch_base(branch + 1) - 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Branch and fill
  // ---------------------------------------------------------------------------
  logic [     BRANCH_W-1:0] branch_r;
  logic [     BRANCH_W-1:0] branch;
  logic [FORNEY_FILL_W-1:0] fill_r;
  logic [FORNEY_FILL_W-1:0] fill;
  logic                     emit_r;
  logic                     emit;
  logic [      GROUP_W-1:0] out_group;
  logic                     stored;

  assign branch    = i_byte_first ? '0 : branch_r;
  assign fill      = i_lock_start ? '0 : fill_r;
  assign out_group = i_group + GROUP_SHIFT;
  assign stored    = (32'(branch) < STORED_BRANCHES);

  // Output starts at the first group start whose bytes all arrived after lock,
  // once the packet counter is confirmed
  always_comb begin
    emit = emit_r && !i_lock_start;
    if (i_byte_first && i_group_valid && (32'(fill) == FORNEY_DELAY) && (out_group == '0)) begin
      emit = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      branch_r <= '0;
      fill_r   <= '0;
      emit_r   <= 1'b0;
    end else begin
      if (!i_lock) begin
        emit_r <= 1'b0;
      end else if (i_byte_valid) begin
        emit_r <= emit;
      end
      if (i_byte_valid) begin
        branch_r <= (32'(branch) == FORNEY_BRANCHES - 1) ? '0 : branch + 1'b1;
        fill_r   <= (32'(fill) == FORNEY_DELAY) ? fill : fill + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Branch pointers
  // ---------------------------------------------------------------------------
  logic [FORNEY_ADDR_W-1:0] pointer_r[STORED_BRANCHES];
  logic [FORNEY_ADDR_W-1:0] address;

  // Selected by comparison with each branch, so that no read passes the
  // stored branches
  always_comb begin
    address = '0;
    for (int unsigned j = 0; j < STORED_BRANCHES; j++) begin
      if (32'(branch) == j) begin
        address = pointer_r[j];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned j = 0; j < STORED_BRANCHES; j++) begin
      if (!i_rst_n || i_flush) begin
        pointer_r[j] <= branch_base(j);
      end else if (i_byte_valid && stored && (32'(branch) == j)) begin
        pointer_r[j] <= (pointer_r[j] == branch_end(j)) ? branch_base(j) : pointer_r[j] + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Delay memory
  // ---------------------------------------------------------------------------
  // Reading and writing one address in the same clock returns the old byte,
  // which is the byte that has waited its full delay.
  localparam int unsigned DELAY_W = 9;  // byte and its erase flag

  logic [DELAY_W-1:0] delayed;

  // enables held off in reset, whatever the start state
  cdm_ram_1r1w #(
      .DEPTH(FORNEY_BYTES),
      .WIDTH(DELAY_W)
  ) u_delay_ram (
      .i_clk  (i_clk),
      .i_we   (i_byte_valid && stored && i_rst_n),
      .i_waddr(address),
      .i_wdata({i_byte_erase, i_byte}),
      .i_re   (i_byte_valid && stored && i_rst_n),
      .i_raddr(address),
      .o_rdata(delayed)
  );

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------
  logic       out_valid_r;
  logic       out_stored_r;
  logic [7:0] out_direct_r;
  logic       out_direct_erase_r;
  logic       out_first_r;
  logic       out_group_start_r;
  logic       abort_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      out_valid_r        <= 1'b0;
      out_stored_r       <= 1'b0;
      out_direct_r       <= '0;
      out_direct_erase_r <= 1'b0;
      out_first_r        <= 1'b0;
      out_group_start_r  <= 1'b0;
      abort_r            <= 1'b0;
    end else begin
      out_valid_r        <= i_byte_valid && i_lock && emit;
      out_stored_r       <= stored;
      out_direct_r       <= i_byte;
      out_direct_erase_r <= i_byte_erase;
      out_first_r        <= i_byte_first;
      out_group_start_r  <= i_byte_first && (out_group == '0);
      abort_r            <= emit_r && !i_lock;
    end
  end

  assign o_valid       = out_valid_r;
  assign o_byte        = out_stored_r ? delayed[7:0] : out_direct_r;
  assign o_byte_erase  = out_stored_r ? delayed[DELAY_W-1] : out_direct_erase_r;
  assign o_first       = out_first_r;
  assign o_group_start = out_group_start_r;
  assign o_abort       = abort_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (32'(branch_base(STORED_BRANCHES)) == FORNEY_BYTES)
    else $error("cdm_outer_forney: branch lengths do not add up to the memory");
  end

  // 204 is a multiple of 12, so every sync byte after the first meets branch
  // 0, except where a move to another phase cuts a packet short
  property p_sync_on_branch_zero;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) i_byte_valid && i_byte_first && !i_lock_start
        && !i_move_start |-> (branch_r == '0);
  endproperty
  a_sync_on_branch_zero :
  assert property (p_sync_on_branch_zero)
  else $error("cdm_outer_forney: sync byte off branch 0");

  property p_output_starts_at_group;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) $past(
        i_rst_n
    ) && $rose(
        emit_r
    ) |-> $past(
        i_byte_first && out_group == '0
    );
  endproperty
  a_output_starts_at_group :
  assert property (p_output_starts_at_group)
  else $error("cdm_outer_forney: output started inside a group");
`endif

endmodule
