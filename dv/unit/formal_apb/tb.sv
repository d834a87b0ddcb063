// =============================================================================
// tb.sv : APB slave proof properties as concurrent assertions
// =============================================================================

module tb;

  import cdm_pkg::*;
  import cdm_ctrl_pkg::*;

  localparam int unsigned TRANSFERS = 6000;
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned AGE_W = 8;
  localparam int unsigned BANK_WAITS = BANK_WAIT_MAX + 1;
  localparam int unsigned MERGE_WAITS = 2 * BANK_WAITS;
  localparam int unsigned SILENT_WAITS = 2 * BANK_TIMEOUT;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Byte address windows of the address map
  function automatic logic address_error(input logic [APB_ADDR_W-1:0] address, input logic write);
    logic [APB_ADDR_W-1:0] word;
    word = address >> 2;
    unique case (address[17:12])
      6'h00: return 1'b0;
      6'h02: begin
        unique case (address[11:10])
          2'd0: return 32'(word[7:0]) >= 45;
          2'd1: return 32'(word[7:0]) >= 177;
          2'd2: return 32'(word[7:0]) >= 17;
          2'd3: return 32'(word[7:0]) >= 68;
        endcase
      end
      6'h04: return 32'(word[8:0]) >= (address[11] ? 504 : 252);
      6'h05: return 32'(word[9:0]) >= 756;
      6'h08, 6'h09, 6'h0A, 6'h0B, 6'h0C, 6'h0D, 6'h0E, 6'h0F: return 32'(word[12:0]) >= 1512;
      default: begin
        if (address[17:16] == 2'b01) begin
          return 32'(word[13:0]) >= 6048;
        end
        if (address[17:16] == 2'b10) begin
          return 32'(word[13:0]) >= 2048;
        end
        if (address[17:16] == 2'b11) begin
          return write || (32'(word[12:0]) >= (address[15] ? 4096 : 6817));
        end
        return 1'b1;
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                         psel;
  logic                         penable;
  logic                         pwrite;
  logic      [  APB_ADDR_W-1:0] paddr;
  logic      [  APB_DATA_W-1:0] pwdata;
  logic      [  APB_STRB_W-1:0] pstrb;
  logic                         pready;
  logic      [  APB_DATA_W-1:0] prdata;
  logic                         pslverr;
  logic      [REG_OFFSET_W-1:0] look_offset;
  logic                         look_write;
  logic      [  APB_DATA_W-1:0] look_wdata;
  logic      [  APB_STRB_W-1:0] look_strb;
  logic      [  APB_DATA_W-1:0] reg_rdata;
  logic                         reg_error;
  list_sel_e                    look_list;
  logic      [ POS_INDEX_W-1:0] look_index;
  logic      [   CARRIER_W-1:0] pos_rdata;
  logic                         reg_wr;
  logic                         pos_wr;
  logic      [REG_OFFSET_W-1:0] wr_offset;
  list_sel_e                    wr_list;
  logic      [ POS_INDEX_W-1:0] wr_index;
  logic      [  APB_DATA_W-1:0] wr_data;
  logic      [  APB_STRB_W-1:0] wr_strb;
  cfg_req_t                     cfg_req;
  cfg_rsp_t                     sdm_rsp;
  cfg_rsp_t                     chest_rsp;
  cfg_rsp_t                     eqm_rsp;

  cdm_ctrl_apb dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_psel         (psel),
      .i_penable      (penable),
      .i_pwrite       (pwrite),
      .i_paddr        (paddr),
      .i_pwdata       (pwdata),
      .i_pstrb        (pstrb),
      .o_pready       (pready),
      .o_prdata       (prdata),
      .o_pslverr      (pslverr),
      .o_look_offset  (look_offset),
      .o_look_write   (look_write),
      .o_look_wdata   (look_wdata),
      .o_look_strb    (look_strb),
      .i_reg_rdata    (reg_rdata),
      .i_reg_error    (reg_error),
      .o_look_list    (look_list),
      .o_look_index   (look_index),
      .i_pos_rdata    (pos_rdata),
      .o_reg_wr       (reg_wr),
      .o_pos_wr       (pos_wr),
      .o_wr_offset    (wr_offset),
      .o_wr_list      (wr_list),
      .o_wr_index     (wr_index),
      .o_wr_data      (wr_data),
      .o_wr_strb      (wr_strb),
      .o_cfg_req      (cfg_req),
      .i_sdm_cfg_rsp  (sdm_rsp),
      .i_chest_cfg_rsp(chest_rsp),
      .i_eqm_cfg_rsp  (eqm_rsp)
  );

  // ---------------------------------------------------------------------------
  // Transfer observer
  // ---------------------------------------------------------------------------
  logic             bank_silent;
  logic             busy_r;
  logic [AGE_W-1:0] age_r;
  logic [AGE_W-1:0] wait_max_r;
  logic             local_r;
  logic             local_error_r;
  logic             address_error_r;
  logic             silent_r;
  logic             request_seen_r;
  logic             bank_write_seen_r;
  logic             start;
  logic             complete;
  logic             local_access;
  logic             partial_write;
  logic             empty_write;
  logic [AGE_W-1:0] wait_max;

  assign start         = rst_n && psel && !busy_r;
  assign complete      = busy_r && pready;
  assign local_access  = (paddr[17:12] == 6'h00) || (paddr[17:12] == 6'h02);
  assign partial_write = pwrite && (pstrb != '0) && (pstrb != '1);
  assign empty_write   = pwrite && (pstrb == '0);

  always_comb begin
    if (local_access || address_error(paddr, pwrite) || empty_write) begin
      wait_max = '0;
    end else if (bank_silent) begin
      wait_max = AGE_W'(partial_write ? SILENT_WAITS : BANK_TIMEOUT);
    end else begin
      wait_max = AGE_W'(partial_write ? MERGE_WAITS : BANK_WAITS);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || complete) begin
      busy_r <= 1'b0;
    end else if (start) begin
      busy_r            <= 1'b1;
      age_r             <= AGE_W'(1);
      wait_max_r        <= wait_max;
      local_r           <= local_access;
      local_error_r     <= (paddr[17:12] == 6'h00) && reg_error;
      address_error_r   <= address_error(paddr, pwrite);
      silent_r          <= bank_silent;
      request_seen_r    <= 1'b0;
      bank_write_seen_r <= 1'b0;
    end else if (busy_r) begin
      age_r <= age_r + 1'b1;
      if (cfg_req.valid) begin
        request_seen_r <= 1'b1;
      end
      if (cfg_req.valid && cfg_req.write) begin
        bank_write_seen_r <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  // The owner answers after a random delay of 0 to 16 clocks, or never while
  // the bank is silent. The other banks raise ready at random.
  logic [AGE_W-1:0] request_age_r;
  logic [AGE_W-1:0] answer_at_r;
  bank_e            owner;
  logic             owner_ready;

  always_comb begin
    unique case (cfg_req.table_id)
      TABLE_INTERP:                     owner = BANK_CHEST;
      TABLE_CARRIER_MER, TABLE_CAPTURE: owner = BANK_EQM;
      default:                          owner = BANK_SDM;
    endcase
  end

  assign owner_ready = cfg_req.valid && !bank_silent && (request_age_r == answer_at_r);

  always_ff @(posedge clk) begin
    if (!rst_n || !cfg_req.valid || owner_ready) begin
      request_age_r <= '0;
      answer_at_r   <= AGE_W'($urandom_range(0, 3) == 0 ? BANK_WAIT_MAX : $urandom_range(0, 4));
    end else begin
      request_age_r <= request_age_r + 1'b1;
    end
  end

  always_comb begin
    sdm_rsp.ready   = (owner == BANK_SDM) ? owner_ready : ($urandom_range(0, 3) == 0);
    sdm_rsp.rdata   = $urandom;
    chest_rsp.ready = (owner == BANK_CHEST) ? owner_ready : ($urandom_range(0, 3) == 0);
    chest_rsp.rdata = $urandom;
    eqm_rsp.ready   = (owner == BANK_EQM) ? owner_ready : ($urandom_range(0, 3) == 0);
    eqm_rsp.rdata   = $urandom;
  end

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------
  function automatic logic [APB_ADDR_W-1:0] pick_address();
    unique case ($urandom_range(
        0, 8
    ))
      0, 1:    return {6'h00, 10'($urandom_range(0, 63)), 2'b00};
      2:       return {6'h02, 2'($urandom), 8'($urandom_range(0, 180)), 2'($urandom)};
      3:       return 18'h04000 + 18'($urandom_range(0, 3100));
      4:       return 18'h08000 + 18'($urandom_range(0, 6100));
      5:       return 18'h20000 + 18'($urandom_range(0, 8300));
      6:       return 18'h10000 + 18'($urandom_range(0, 24300));
      7:       return 18'h30000 + 18'($urandom_range(0, 32767));
      default: return 18'($urandom);
    endcase
  endfunction

  int unsigned failures = 0;
  int unsigned completions = 0;
  int unsigned errors_seen = 0;
  int unsigned merges = 0;
  int unsigned watchdogs = 0;
  int unsigned resets = 0;
  int unsigned cycle = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
    end
    if (complete) begin
      completions <= completions + 1;
      if (pslverr) errors_seen <= errors_seen + 1;
      if (bank_write_seen_r && age_r > 3) merges <= merges + 1;
      if (silent_r && pslverr && !local_r && !address_error_r) watchdogs <= watchdogs + 1;
    end
  end

  task automatic transfer();
    logic reset_now;
    psel      = 1'b1;
    penable   = 1'b0;
    pwrite    = $urandom_range(0, 1);
    paddr     = pick_address();
    pwdata    = $urandom;
    pstrb     = ($urandom_range(0, 1) == 0) ? 4'hF : 4'($urandom);
    reg_error = ($urandom_range(0, 4) == 0);
    reg_rdata = $urandom;
    pos_rdata = CARRIER_W'($urandom);
    reset_now = ($urandom_range(0, 199) == 0);
    @(negedge clk);
    penable = 1'b1;
    while (!pready) begin
      if (reset_now && ($urandom_range(0, 3) == 0)) begin
        rst_n = 1'b0;
        resets++;
        @(negedge clk);
        rst_n   = 1'b1;
        psel    = 1'b0;
        penable = 1'b0;
        return;
      end
      reg_error = $urandom_range(0, 1);
      reg_rdata = $urandom;
      @(negedge clk);
    end
    @(negedge clk);
    penable = 1'b0;
    psel    = ($urandom_range(0, 1) == 0);
    if (!psel) begin
      repeat ($urandom_range(0, 2)) @(negedge clk);
    end
  endtask

  initial begin
    rst_n       = 1'b0;
    psel        = 1'b0;
    penable     = 1'b0;
    pwrite      = 1'b0;
    paddr       = '0;
    pwdata      = '0;
    pstrb       = '0;
    reg_error   = 1'b0;
    reg_rdata   = '0;
    pos_rdata   = '0;
    bank_silent = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned number = 0; number < TRANSFERS; number++) begin
      // The design's own bound check expects a healthy bank, so it is held
      // off while the bank is silent.
      if ((number % 500) == 0) begin
        bank_silent = ((number / 500) % 4 == 3);
        if (bank_silent) begin
          $assertoff(0, dut.a_bank_bound);
        end else begin
          $asserton(0, dut.a_bank_bound);
        end
      end
      transfer();
    end
    psel = 1'b0;
    repeat (4) @(negedge clk);

    if (completions < TRANSFERS / 2 || errors_seen < 100 || merges < 50 || watchdogs < 20 || resets < 5) begin
      $error(
          "stimulus too weak: %0d completions, %0d errors, %0d merges, %0d watchdogs, %0d resets",
          completions, errors_seen, merges, watchdogs, resets);
      failures++;
    end
    if (failures == 0) $display("TEST PASSED");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy_r |-> (age_r <= wait_max_r + 1'b1) && ((age_r != wait_max_r + 1'b1) || pready))
  else begin
    failures++;
    $error("no PREADY after %0d access cycles, bound %0d wait states", $sampled(age_r),
           $sampled(wait_max_r));
  end

  a_local_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n) start && (wait_max == '0) |=> pready)
  else begin
    failures++;
    $error("wait state on a register, list, empty write or error access");
  end

  a_bank_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      start && !bank_silent |-> ##[1:MERGE_WAITS+1] pready)
  else begin
    failures++;
    $error("bank access beyond %0d wait states", MERGE_WAITS);
  end

  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> busy_r && psel && penable)
  else begin
    failures++;
    $error("PREADY outside an access cycle");
  end

  a_error_in_completion :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else begin
    failures++;
    $error("PSLVERR outside the completing cycle");
  end

  a_rdata_in_read :
  assert property (@(posedge clk) disable iff (!rst_n) (prdata != '0) |-> pready && !pwrite && !pslverr)
  else begin
    failures++;
    $error("PRDATA %h outside a read completion", $sampled(prdata));
  end

  a_write_in_completion :
  assert property (@(posedge clk) disable iff (!rst_n) reg_wr || pos_wr |-> pready && pwrite && !pslverr)
  else begin
    failures++;
    $error("local write outside an OKAY write completion");
  end

  a_error_no_write :
  assert property (@(posedge clk) disable iff (!rst_n) complete && pslverr && !silent_r |-> !bank_write_seen_r)
  else begin
    failures++;
    $error("bank written by an access that answered PSLVERR");
  end

  a_address_error :
  assert property (@(posedge clk) disable iff (!rst_n) complete && address_error_r |-> pslverr && !request_seen_r)
  else begin
    failures++;
    $error("unmapped address without PSLVERR or with a bank request");
  end

  a_local_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      complete && local_r && !address_error_r |-> pslverr == local_error_r)
  else begin
    failures++;
    $error("register or list access answered PSLVERR %0b, expected %0b", $sampled(pslverr),
           $sampled(local_error_r));
  end

  a_bank_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      complete && !local_r && !address_error_r && !silent_r |-> !pslverr)
  else begin
    failures++;
    $error("bank access in range answered PSLVERR");
  end

  a_request_in_transfer :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_req.valid |-> busy_r)
  else begin
    failures++;
    $error("bank request outside a transfer");
  end

endmodule
