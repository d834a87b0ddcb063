// =============================================================================
// ram_pair_check.sv : random traffic on both RAM wrappers of one size
// =============================================================================

module ram_pair_check #(
    parameter int unsigned DEPTH  = 1512,
    parameter int unsigned WIDTH  = 10,
    parameter int unsigned CYCLES = 8000
) (
    input  logic        i_clk,
    output logic        o_done,
    output int unsigned o_errors
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned RECENT = 16;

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
  ) u_sp (
      .i_clk  (i_clk),
      .i_en   (sp_en),
      .i_we   (sp_we),
      .i_addr (sp_addr),
      .i_wdata(sp_wdata),
      .o_rdata(sp_rdata)
  );

  cdm_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dp (
      .i_clk  (i_clk),
      .i_we   (dp_we),
      .i_waddr(dp_waddr),
      .i_wdata(dp_wdata),
      .i_re   (dp_re),
      .i_raddr(dp_raddr),
      .o_rdata(dp_rdata)
  );

  // ---------------------------------------------------------------------------
  // Array models
  // ---------------------------------------------------------------------------
  logic        [ WIDTH-1:0] sp_model      [ DEPTH];
  logic        [ WIDTH-1:0] dp_model      [ DEPTH];
  bit                       sp_written    [ DEPTH];
  bit                       dp_written    [ DEPTH];
  logic        [ADDR_W-1:0] sp_recent     [RECENT];
  logic        [ADDR_W-1:0] dp_recent     [RECENT];
  logic        [ WIDTH-1:0] sp_expect;
  logic        [ WIDTH-1:0] dp_expect;
  bit                       sp_known;
  bit                       dp_known;
  logic        [ADDR_W-1:0] dp_last_waddr;
  bit                       dp_last_we;
  int unsigned              sp_checks;
  int unsigned              dp_checks;
  int unsigned              collisions;
  int unsigned              forwards;
  int unsigned              top_reads;

  // Uniform, recently written, or the last rows of the array
  function automatic logic [ADDR_W-1:0] pick(logic [ADDR_W-1:0] recent[RECENT]);
    case ($urandom_range(
        0, 7
    ))
      0, 1, 2: return ADDR_W'($urandom_range(0, DEPTH - 1));
      3:       return ADDR_W'($urandom_range(DEPTH - 4, DEPTH - 1));
      default: return recent[$urandom_range(0, RECENT-1)];
    endcase
  endfunction

  initial begin
    o_done     = 1'b0;
    o_errors   = 0;
    sp_checks  = 0;
    dp_checks  = 0;
    collisions = 0;
    forwards   = 0;
    top_reads  = 0;
    sp_en      = 1'b0;
    sp_we      = 1'b0;
    sp_addr    = '0;
    sp_wdata   = '0;
    dp_we      = 1'b0;
    dp_re      = 1'b0;
    dp_waddr   = '0;
    dp_raddr   = '0;
    dp_wdata   = '0;
    sp_known   = 1'b0;
    dp_known   = 1'b0;
    dp_last_we = 1'b0;
    for (int unsigned row = 0; row < DEPTH; row++) begin
      sp_written[row] = 1'b0;
      dp_written[row] = 1'b0;
    end
    for (int unsigned slot = 0; slot < RECENT; slot++) begin
      sp_recent[slot] = ADDR_W'($urandom_range(0, DEPTH - 1));
      dp_recent[slot] = ADDR_W'($urandom_range(0, DEPTH - 1));
    end

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge i_clk);

      // Output of the last read, held over writes and idle clocks
      if (sp_known) begin
        sp_checks++;
        if (sp_rdata !== sp_expect) begin
          $error("%0dx%0d single port read %h, expected %h", DEPTH, WIDTH, sp_rdata, sp_expect);
          o_errors++;
        end
      end
      if (dp_known) begin
        dp_checks++;
        if (dp_rdata !== dp_expect) begin
          $error("%0dx%0d two port read %h, expected %h", DEPTH, WIDTH, dp_rdata, dp_expect);
          o_errors++;
        end
      end

      // Single port
      sp_en    = ($urandom_range(0, 3) != 0);
      sp_we    = ($urandom_range(0, 1) != 0);
      sp_addr  = pick(sp_recent);
      sp_wdata = WIDTH'({$urandom, $urandom, $urandom});
      if (sp_en && sp_we) begin
        sp_model[sp_addr] = sp_wdata;
        sp_written[sp_addr] = 1'b1;
        sp_recent[$urandom_range(0, RECENT-1)] = sp_addr;
      end else if (sp_en) begin
        sp_known  = sp_written[sp_addr];
        sp_expect = sp_model[sp_addr];
        if (sp_addr == ADDR_W'(DEPTH - 1)) top_reads++;
      end

      // Two port, a read of the row being written returns the old word
      dp_we    = ($urandom_range(0, 2) != 0);
      dp_re    = ($urandom_range(0, 2) != 0);
      dp_waddr = pick(dp_recent);
      dp_wdata = WIDTH'({$urandom, $urandom, $urandom});
      case ($urandom_range(
          0, 5
      ))
        0:       dp_raddr = dp_waddr;
        1:       dp_raddr = dp_last_waddr;
        default: dp_raddr = pick(dp_recent);
      endcase
      if (dp_re) begin
        dp_known  = dp_written[dp_raddr];
        dp_expect = dp_model[dp_raddr];
        if (dp_known && dp_we && dp_raddr == dp_waddr) collisions++;
        if (dp_known && dp_last_we && dp_raddr == dp_last_waddr) forwards++;
      end
      if (dp_we) begin
        dp_model[dp_waddr] = dp_wdata;
        dp_written[dp_waddr] = 1'b1;
        dp_recent[$urandom_range(0, RECENT-1)] = dp_waddr;
      end
      dp_last_we    = dp_we;
      dp_last_waddr = dp_waddr;
    end

    if (sp_checks < CYCLES / 2 || dp_checks < CYCLES / 2 || collisions < 50 || forwards < 50) begin
      $error("%0dx%0d stimulus too weak: %0d and %0d checks, %0d collisions, %0d forwards", DEPTH,
             WIDTH, sp_checks, dp_checks, collisions, forwards);
      o_errors++;
    end
    $display("%0dx%0d: %0d single port and %0d two port checks, %0d collisions, %0d forwards",
             DEPTH, WIDTH, sp_checks, dp_checks, collisions, forwards);
    o_done = 1'b1;
  end

endmodule
