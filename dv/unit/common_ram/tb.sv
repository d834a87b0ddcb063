// =============================================================================
// tb.sv : RAM wrappers against an array model
// =============================================================================

module tb;

  localparam int unsigned DEPTH  = 96;
  localparam int unsigned WIDTH  = 20;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned CYCLES = 20000;

  logic              clk;
  logic              sp_en;
  logic              sp_we;
  logic [ADDR_W-1:0] sp_addr;
  logic [ WIDTH-1:0] sp_wdata;
  logic [ WIDTH-1:0] sp_rdata;
  logic              dp_we;
  logic [ADDR_W-1:0] dp_waddr;
  logic [ WIDTH-1:0] dp_wdata;
  logic              dp_re;
  logic [ADDR_W-1:0] dp_raddr;
  logic [ WIDTH-1:0] dp_rdata;

  cdm_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) ram_sp (
      .i_clk  (clk),
      .i_en   (sp_en),
      .i_we   (sp_we),
      .i_addr (sp_addr),
      .i_wdata(sp_wdata),
      .o_rdata(sp_rdata)
  );

  cdm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) ram_dp (
      .i_clk  (clk),
      .i_we   (dp_we),
      .i_waddr(dp_waddr),
      .i_wdata(dp_wdata),
      .i_re   (dp_re),
      .i_raddr(dp_raddr),
      .o_rdata(dp_rdata)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Models
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] sp_model    [DEPTH];
  logic [WIDTH-1:0] dp_model    [DEPTH];
  bit               sp_written  [DEPTH];
  bit               dp_written  [DEPTH];
  logic [WIDTH-1:0] sp_expect;
  logic [WIDTH-1:0] dp_expect;
  bit               sp_check;
  bit               dp_check;
  int unsigned      errors = 0;
  int unsigned      checks = 0;
  int unsigned      collisions = 0;

  initial begin
    sp_en = 1'b0;
    sp_we = 1'b0;
    dp_we = 1'b0;
    dp_re = 1'b0;
    sp_check = 1'b0;
    dp_check = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      sp_written[i] = 1'b0;
      dp_written[i] = 1'b0;
    end

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      // results of the previous clock
      if (sp_check) begin
        checks++;
        if (sp_rdata !== sp_expect) begin
          $error("single port read %h, expected %h", sp_rdata, sp_expect);
          errors++;
        end
      end
      if (dp_check) begin
        checks++;
        if (dp_rdata !== dp_expect) begin
          $error("two port read %h, expected %h", dp_rdata, dp_expect);
          errors++;
        end
      end

      // single port: a write keeps the previous read data
      sp_en    = ($urandom_range(0, 3) != 0);
      sp_we    = ($urandom_range(0, 1) != 0);
      sp_addr  = ADDR_W'($urandom_range(0, DEPTH - 1));
      sp_wdata = WIDTH'($urandom);
      if (sp_en && !sp_we) begin
        sp_check  = sp_written[sp_addr];
        sp_expect = sp_model[sp_addr];
      end else if (sp_en && sp_we) begin
        sp_model[sp_addr]   = sp_wdata;
        sp_written[sp_addr] = 1'b1;
      end

      // two port: a read of the address being written returns the old word
      dp_we    = ($urandom_range(0, 1) != 0);
      dp_re    = ($urandom_range(0, 1) != 0);
      dp_waddr = ADDR_W'($urandom_range(0, DEPTH - 1));
      dp_raddr = ($urandom_range(0, 7) == 0) ? dp_waddr : ADDR_W'($urandom_range(0, DEPTH - 1));
      dp_wdata = WIDTH'($urandom);
      dp_check = dp_re && dp_written[dp_raddr];
      if (dp_check) dp_expect = dp_model[dp_raddr];
      if (dp_re && dp_we && dp_raddr == dp_waddr && dp_written[dp_raddr]) collisions++;
      if (!dp_re) dp_check = 1'b0;
      if (dp_we) begin
        dp_model[dp_waddr]   = dp_wdata;
        dp_written[dp_waddr] = 1'b1;
      end
      if (!(sp_en && !sp_we)) sp_check = sp_check && !(sp_en && sp_we) && 1'b0;
    end

    if (checks < CYCLES / 2 || collisions == 0) begin
      $error("stimulus too weak: %0d checks, %0d collisions", checks, collisions);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
