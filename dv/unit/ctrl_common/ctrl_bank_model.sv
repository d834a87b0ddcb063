// =============================================================================
// ctrl_bank_model.sv : table bank with random ready delay
// =============================================================================

module ctrl_bank_model
  import cdm_pkg::*;
#(
    parameter int unsigned OWNER = 0  // 0 demapper, 1 estimator, 2 equalizer
) (
    input  logic     clk,
    input  logic     rst_n,
    input  cfg_req_t req,
    output cfg_rsp_t rsp
);

  int unsigned        delay_max = 15;
  bit                 silent = 1'b0;  // never answers, to test the watchdog
  int unsigned        reads = 0;
  int unsigned        writes = 0;
  int unsigned        errors = 0;
  logic        [31:0] mem                                                   [int];

  // content before the first write, known to the testbench
  function automatic logic [31:0] initial_word(input int key);
    return 32'hA5A5_0000 ^ 32'(key * 32'h9E37);
  endfunction

  function automatic int word_key(input table_e table_id, input logic [TABLE_ADDR_W-1:0] addr);
    return int'(table_id) * 65536 + int'(addr);
  endfunction

  function automatic logic [31:0] peek(input table_e table_id, input logic [TABLE_ADDR_W-1:0] addr);
    int key;
    key = word_key(table_id, addr);
    return mem.exists(key) ? mem[key] : initial_word(key);
  endfunction

  function automatic bit mine(input table_e table_id);
    unique case (table_id)
      TABLE_INTERP:                     return OWNER == 1;
      TABLE_CARRIER_MER, TABLE_CAPTURE: return OWNER == 2;
      default:                          return OWNER == 0;
    endcase
  endfunction

  typedef enum {
    BANK_IDLE,
    BANK_WAIT,
    BANK_READY
  } bank_state_e;

  bank_state_e state;
  int unsigned countdown;
  cfg_req_t    held;

  task automatic serve();
    rsp.ready <= 1'b1;
    rsp.rdata <= held.write ? 32'($urandom) : peek(held.table_id, held.addr);
    if (held.write) begin
      mem[word_key(held.table_id, held.addr)] = held.wdata;
      writes++;
    end else begin
      reads++;
    end
    state <= BANK_READY;
  endtask

  // ready comes 1 to delay_max + 1 clocks after the request appears
  always @(posedge clk) begin
    if (!rst_n) begin
      state     <= BANK_IDLE;
      rsp       <= '0;
      countdown <= 0;
    end else begin
      unique case (state)
        BANK_IDLE: begin
          rsp <= '0;
          if (req.valid && mine(req.table_id) && !silent) begin
            held = req;
            countdown = (delay_max == 0) ? 0 : $urandom_range(delay_max, 0);
            if (countdown == 0) begin
              serve();
            end else begin
              countdown = countdown - 1;
              state <= BANK_WAIT;
            end
          end
        end
        BANK_WAIT: begin
          if (req != held) begin
            $error("bank request changed while waiting");
            errors++;
          end
          if (countdown == 0) begin
            serve();
          end else begin
            countdown = countdown - 1;
          end
        end
        BANK_READY: begin
          rsp   <= '0;
          state <= BANK_IDLE;
        end
      endcase
    end
  end

endmodule
