// =============================================================================
// ctrl_apb_master.sv : APB4 master with random idle gaps
// =============================================================================

module ctrl_apb_master (
    input  logic        clk,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [17:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic        pready,
    input  logic [31:0] prdata,
    input  logic        pslverr
);

  localparam int unsigned WAIT_LIMIT = 1000;

  int unsigned idle_max = 2;
  int unsigned transfers = 0;
  int unsigned wait_cycles = 0;
  int unsigned max_wait = 0;

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end

  // Drives on the falling edge and samples on the rising edge. The setup
  // cycle starts at the next falling edge, after 0 to idle_max idle cycles.
  task automatic transfer(input logic write, input logic [17:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output logic error,
                          output int unsigned waits);
    int unsigned idle;
    idle = (idle_max == 0) ? 0 : $urandom_range(idle_max, 0);
    repeat (idle) @(negedge clk);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? wdata : 32'($urandom);
    pstrb   = write ? strb : 4'h0;
    pprot   = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      waits++;
      if (waits > WAIT_LIMIT) begin
        $error("transfer to %h got no PREADY in %0d cycles", addr, WAIT_LIMIT);
        $finish;
      end
    end
    rdata = prdata;
    error = pslverr;
    transfers++;
    wait_cycles += waits;
    if (waits > max_wait) max_wait = waits;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    paddr   = 18'($urandom);
    pwdata  = 32'($urandom);
    pstrb   = 4'($urandom);
    pwrite  = 1'($urandom);
  endtask

  task automatic write(input logic [17:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output logic error);
    logic [31:0] unused_rdata;
    int unsigned unused_waits;
    transfer(1'b1, addr, data, strb, unused_rdata, error, unused_waits);
  endtask

  task automatic read(input logic [17:0] addr, output logic [31:0] data, output logic error);
    int unsigned unused_waits;
    transfer(1'b0, addr, '0, '0, data, error, unused_waits);
  endtask

endmodule
