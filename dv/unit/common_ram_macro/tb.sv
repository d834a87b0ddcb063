// =============================================================================
// tb.sv : macro tiling of the RAM wrappers against array models
// =============================================================================

module tb;

  localparam int unsigned SIZES = 6;
  localparam int unsigned DEPTHS[SIZES] = '{1512, 6048, 2273, 612, 4097, 2600};
  localparam int unsigned WIDTHS[SIZES] = '{10, 40, 64, 8, 1, 33};

  logic                    clk;
  logic        [SIZES-1:0] done;
  int unsigned             errors[SIZES];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  for (genvar size = 0; size < SIZES; size++) begin : g_size
    ram_pair_check #(
        .DEPTH(DEPTHS[size]),
        .WIDTH(WIDTHS[size])
    ) u_check (
        .i_clk   (clk),
        .o_done  (done[size]),
        .o_errors(errors[size])
    );
  end

  initial begin
    int unsigned total;
    wait (&done);
    total = 0;
    for (int size = 0; size < SIZES; size++) total += errors[size];
    if (total == 0) $display("TEST PASSED");
    else $error("%0d mismatches", total);
    $finish;
  end

endmodule
