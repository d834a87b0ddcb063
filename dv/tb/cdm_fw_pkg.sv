// =============================================================================
// cdm_fw_pkg.sv : APB driver and firmware model
// =============================================================================

package cdm_fw_pkg;
  import cdm_pkg::*;
  import cdm_regs_pkg::*;
  import cdm_tx_pkg::*;

  // A bank that has not answered after 64 cycles is faulty, so the slave
  // must end every access well before this.
  localparam int unsigned APB_WAIT_LIMIT = 80;

  typedef enum {
    APB_OKAY,
    APB_ERROR,
    APB_ANY
  } apb_expect_e;

  function automatic logic [31:0] rw_mask(int unsigned offset);
    foreach (REG_OFFSET[i]) if (REG_OFFSET[i] == offset) return REG_RW_MASK[i];
    return '0;
  endfunction

  // ===========================================================================
  // APB4 master
  // ===========================================================================
  class cdm_apb_driver;
    virtual cdm_apb_if vif;
    int unsigned       errors;
    int unsigned       transfers;
    int unsigned       max_waits;
    int unsigned       idle_max   = 2;
    cdm_rng            rng;

    function new(virtual cdm_apb_if vif, longint unsigned seed);
      this.vif = vif;
      rng = new(seed);
      errors = 0;
      transfers = 0;
      max_waits = 0;
    endfunction

    // Bus idle, driven before reset is released
    function void idle();
      vif.psel = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite = 1'b0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
      vif.pprot = '0;
    endfunction

    // Drives on the falling edge and samples on the rising edge. With
    // at_edge set the caller is already at a falling edge and the setup cycle
    // starts there, which places an access in an exact cycle.
    task automatic transfer(input bit write, input int unsigned address, input logic [31:0] wdata,
                            input logic [3:0] strobe, output logic [31:0] rdata, output bit error,
                            input bit at_edge = 1'b0);
      int unsigned waits = 0;
      int unsigned gap;
      if (!at_edge) begin
        gap = rng.below(idle_max + 1);
        repeat (gap + 1) @(negedge vif.clk);
      end
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = write;
      vif.paddr = 18'(address);
      vif.pwdata = write ? wdata : 32'h0;
      vif.pstrb = write ? strobe : 4'h0;
      vif.pprot = 3'(rng.below(8));
      @(negedge vif.clk);
      vif.penable = 1'b1;
      forever begin
        @(posedge vif.clk);
        if (vif.pready === 1'b1) break;
        waits++;
        if (waits > APB_WAIT_LIMIT) begin
          $error("APB %s at 0x%05h: no PREADY after %0d cycles", write ? "write" : "read", address,
                 waits);
          errors++;
          break;
        end
      end
      rdata = vif.prdata;
      error = (vif.pslverr === 1'b1);
      if (waits > max_waits) max_waits = waits;
      transfers++;
      @(negedge vif.clk);
      vif.psel = 1'b0;
      vif.penable = 1'b0;
    endtask

    local function void check_response(string kind, int unsigned address, bit error,
                                       apb_expect_e expect_response);
      if (expect_response == APB_OKAY && error) begin
        $error("APB %s at 0x%05h: unexpected PSLVERR", kind, address);
        errors++;
      end
      if (expect_response == APB_ERROR && !error) begin
        $error("APB %s at 0x%05h: PSLVERR expected", kind, address);
        errors++;
      end
    endfunction

    task automatic write(input int unsigned address, input logic [31:0] data,
                         input logic [3:0] strobe = 4'hF,
                         input apb_expect_e expect_response = APB_OKAY, input bit at_edge = 1'b0);
      logic [31:0] unused;
      bit          error;
      transfer(1'b1, address, data, strobe, unused, error, at_edge);
      check_response("write", address, error, expect_response);
    endtask

    task automatic read(input int unsigned address, output logic [31:0] data,
                        input apb_expect_e expect_response = APB_OKAY, input bit at_edge = 1'b0);
      bit error;
      transfer(1'b0, address, 32'h0, 4'h0, data, error, at_edge);
      check_response("read", address, error, expect_response);
      if (error && data !== 32'h0) begin
        $error("APB read at 0x%05h: PRDATA 0x%08h on PSLVERR, expected 0", address, data);
        errors++;
      end
    endtask

    task automatic read_expect(input int unsigned address, input logic [31:0] expected,
                               input logic [31:0] mask = 32'hFFFF_FFFF, input bit at_edge = 1'b0);
      logic [31:0] data;
      read(address, data, APB_OKAY, at_edge);
      if ((data & mask) !== (expected & mask)) begin
        $error("APB read at 0x%05h: 0x%08h, expected 0x%08h under mask 0x%08h", address, data,
               expected, mask);
        errors++;
      end
    endtask

    task automatic read_expect_at_edge(input int unsigned address, input logic [31:0] expected);
      read_expect(address, expected, 32'hFFFF_FFFF, 1'b1);
    endtask
  endclass

  // ===========================================================================
  // Firmware
  // ===========================================================================
  class cdm_firmware;
    cdm_apb_driver apb;
    cdm_tx_config  config_h;
    int unsigned   errors;
    bit            verify_tables = 1'b1;
    int unsigned   extra_offsets[$];
    logic [31:0]   extra_values [$];

    function new(cdm_apb_driver apb, cdm_tx_config config_h);
      this.apb = apb;
      this.config_h = config_h;
      errors = 0;
    endfunction

    function logic [31:0] tx_cfg_value();
      logic [31:0] value = '0;
      value[TX_CFG_MODE_SHIFT+:1] = config_h.mode;
      value[TX_CFG_GUARD_SHIFT+:2] = config_h.guard;
      value[TX_CFG_BANDWIDTH_SHIFT+:2] = config_h.bandwidth;
      value[TX_CFG_CONSTELLATION_SHIFT+:2] = config_h.constellation;
      value[TX_CFG_RATE_SHIFT+:3] = config_h.rate;
      return value;
    endfunction

    // -------------------------------------------------------------------------
    // Tables
    // -------------------------------------------------------------------------
    task automatic load_table(string name, int unsigned base, int unsigned words,
                              ref int values[$]);
      if (values.size() > words) begin
        $error("%s: %0d entries do not fit %0d words", name, values.size(), words);
        errors++;
        return;
      end
      foreach (values[i]) apb.write(base + 4 * i, values[i]);
      if (verify_tables) begin
        foreach (values[i]) apb.read_expect(base + 4 * i, values[i]);
      end
    endtask

    task automatic load_tables();
      int list[$];
      cdm_tables tables = config_h.tables;
      load_table("cp_2k", TABLE_CP_2K_BASE, TABLE_CP_2K_WORDS, tables.cp_2k);
      load_table("cp_8k", TABLE_CP_8K_BASE, TABLE_CP_8K_WORDS, tables.cp_8k);
      load_table("tps_2k", TABLE_TPS_2K_BASE, TABLE_TPS_2K_WORDS, tables.tps_2k);
      load_table("tps_8k", TABLE_TPS_8K_BASE, TABLE_TPS_8K_WORDS, tables.tps_8k);
      tables.perm(config_h.constellation, list);
      case (config_h.constellation)
        CONST_QPSK:  load_table("perm_qpsk", TABLE_PERM_QPSK_BASE, TABLE_PERM_QPSK_WORDS, list);
        CONST_16QAM: load_table("perm_16qam", TABLE_PERM_16QAM_BASE, TABLE_PERM_16QAM_WORDS, list);
        default:     load_table("perm_64qam", TABLE_PERM_64QAM_BASE, TABLE_PERM_64QAM_WORDS, list);
      endcase
      if (config_h.mode == MODE_2K) begin
        load_table("hq_2k", TABLE_HQ_2K_BASE, TABLE_HQ_2K_WORDS, tables.hq_2k);
      end else begin
        load_table("hq_8k", TABLE_HQ_8K_BASE, TABLE_HQ_8K_WORDS, tables.hq_8k);
      end
      load_table("interp_sets", TABLE_INTERP_BASE, TABLE_INTERP_WORDS, tables.interp);
    endtask

    // Position lists live in flops and return to 0 on i_rst_n
    task automatic load_position_lists();
      cdm_tables tables = config_h.tables;
      load_table("cp_2k", TABLE_CP_2K_BASE, TABLE_CP_2K_WORDS, tables.cp_2k);
      load_table("cp_8k", TABLE_CP_8K_BASE, TABLE_CP_8K_WORDS, tables.cp_8k);
      load_table("tps_2k", TABLE_TPS_2K_BASE, TABLE_TPS_2K_WORDS, tables.tps_2k);
      load_table("tps_8k", TABLE_TPS_8K_BASE, TABLE_TPS_8K_WORDS, tables.tps_8k);
    endtask

    // -------------------------------------------------------------------------
    // Registers
    // -------------------------------------------------------------------------
    task automatic check_identity();
      apb.read_expect(ID, ID_RESET);
    endtask

    // TX_CFG goes in by byte lanes, and an illegal constellation must bounce
    task automatic program_registers();
      logic [31:0] tx_cfg = tx_cfg_value();
      logic [31:0] illegal;

      apb.write(TX_CFG, tx_cfg, 4'b0001);
      apb.write(TX_CFG, tx_cfg, 4'b0010);
      apb.write(TX_CFG, tx_cfg, 4'b0100);
      apb.write(TX_CFG, tx_cfg, 4'b1000);
      apb.read_expect(TX_CFG, tx_cfg, rw_mask(TX_CFG));
      illegal = tx_cfg;
      illegal[TX_CFG_CONSTELLATION_SHIFT+:2] = 2'd3;
      apb.write(TX_CFG, illegal, 4'hF, APB_ERROR);
      apb.read_expect(TX_CFG, tx_cfg, rw_mask(TX_CFG));

      apb.write(CHEST_CFG, 32'(config_h.pilot_seed) << CHEST_CFG_PILOT_SEED_SHIFT);
      apb.write(ED_SEED, 32'(config_h.dispersal_seed) << ED_SEED_ED_SEED_SHIFT);
      apb.write(TPS_SYNC, 32'(config_h.tps_sync) << TPS_SYNC_TPS_SYNC_WORD_SHIFT);
      apb.write(ED_SEED, 32'h0, 4'hF, APB_ERROR);
      apb.read_expect(CHEST_CFG, 32'(config_h.pilot_seed), CHEST_CFG_PILOT_SEED_MASK);
      apb.read_expect(ED_SEED, 32'(config_h.dispersal_seed), ED_SEED_ED_SEED_MASK);
      apb.read_expect(TPS_SYNC, 32'(config_h.tps_sync), TPS_SYNC_TPS_SYNC_WORD_MASK);

      // An unassigned offset, a read-only window and a word past a table
      apb.write('h24, 32'hFFFF_FFFF, 4'hF, APB_ERROR);
      apb.read_expect(TX_CFG, tx_cfg, rw_mask(TX_CFG));
      apb.write(TABLE_CARRIER_MER_BASE, 32'h0, 4'hF, APB_ERROR);
      begin
        logic [31:0] data;
        apb.read(TABLE_CAPTURE_BASE + 4 * TABLE_CAPTURE_WORDS, data, APB_ERROR);
      end

      apb.write(
          IRQ_ENABLE,
          IRQ_ENABLE_LOCK_GAINED_MASK | IRQ_ENABLE_LOCK_LOST_MASK | IRQ_ENABLE_FIFO_DROP_MASK);

      // Registers a test sets beyond these
      foreach (extra_offsets[i]) begin
        apb.write(extra_offsets[i], extra_values[i]);
        apb.read_expect(extra_offsets[i], extra_values[i], rw_mask(extra_offsets[i]));
      end
    endtask

    function void add_register(int unsigned offset, logic [31:0] value);
      extra_offsets.push_back(offset);
      extra_values.push_back(value);
    endfunction

    task automatic enable_acquisition();
      apb.write(CTRL, CTRL_ACQ_ENABLE_MASK);
    endtask

    // Whole start-up after i_rst_n
    task automatic start();
      check_identity();
      load_tables();
      program_registers();
      enable_acquisition();
    endtask

    task automatic lock_state(output logic [2:0] state, output bit lock);
      logic [31:0] data;
      apb.read(LOCK_STATE, data);
      state = data[LOCK_STATE_STATE_SHIFT+:3];
      lock  = data[LOCK_STATE_LOCK_SHIFT];
    endtask

    task automatic read_register(input int unsigned address, output logic [31:0] data);
      apb.read(address, data);
    endtask
  endclass

endpackage
