// =============================================================================
// cdm_ts_pkg.sv : transport stream sink and packet scoreboard
// =============================================================================

package cdm_ts_pkg;
  import cdm_pkg::*;
  import cdm_tx_pkg::*;
  import cdm_cover_pkg::*;

  localparam byte unsigned TRANSPORT_ERROR = 8'h80;

  // ===========================================================================
  // Scoreboard
  // ===========================================================================
  // Packets are matched by the sequence number in bytes 1 to 4. An unflagged
  // packet must equal the transmitted one and follow the previous packet
  // directly. A flagged packet may be wrong and takes the next number. After
  // a change of multiplex, next_tx names the new transmitter, and the first
  // unflagged packet equal to one of its packets moves the scoreboard to it.
  class cdm_scoreboard;
    cdm_ofdm_tx  tx;
    cdm_ofdm_tx  next_tx;
    longint      last_sequence;
    bit          gap_allowed;
    int unsigned delivered;
    int unsigned correct;
    int unsigned flagged;
    int unsigned errors;
    int unsigned since_gap;
    int unsigned gaps;
    bit          quiet;
    bit          drops_allowed;
    int unsigned missing;
    int unsigned drop_positions[$];
    real         sampling_offset_ppm;
    bit          collect;

    function new(cdm_ofdm_tx tx);
      this.tx = tx;
      last_sequence = -1;
      gap_allowed = 1'b1;
      delivered = 0;
      correct = 0;
      flagged = 0;
      errors = 0;
      since_gap = 0;
      gaps = 0;
      quiet = 1'b0;
      drops_allowed = 1'b0;
      missing = 0;
      sampling_offset_ppm = 0.0;
      collect = 1'b0;
    endfunction

    // Quiet mode lets a self-check plant faults without failing the run
    local function void fail(string message);
      errors++;
      if (quiet) $display("scoreboard: %s", message);
      else $error("scoreboard: %s", message);
    endfunction

    // After a reset or flush the stream may skip packets
    function void allow_gap();
      gap_allowed = 1'b1;
      since_gap   = 0;
    endfunction

    function void receive(packet_t packet, bit flag);
      longint sequence_number = longint'(packet_sequence(packet));
      delivered++;
      since_gap++;
      if (flag) begin
        flagged++;
        if (!gap_allowed && last_sequence >= 0) last_sequence++;
        return;
      end

      // Keep the null test in an if of its own. Verilator reads the wide
      // packet before the && is decided and stops on a null next_tx.
      if (next_tx != null) begin
        if (sequence_number < longint'(next_tx.packets.size()) &&
            packet === next_tx.packets[sequence_number]) begin
          tx = next_tx;
          next_tx = null;
          last_sequence = -1;
          gap_allowed = 1'b1;
          since_gap = 1;
        end
      end

      if (sequence_number >= longint'(tx.packets.size())) begin
        fail($sformatf(
             "packet %0d delivered but never transmitted (%0d so far)",
             sequence_number,
             tx.packets.size()
             ));
        return;
      end
      if (packet !== tx.packets[sequence_number]) begin
        fail($sformatf("unflagged packet %0d differs from the transmitted one", sequence_number));
        report_difference(packet, tx.packets[sequence_number]);
      end else begin
        correct++;
        if (collect) begin
          coverage().packet(tx.config_h.mode, tx.config_h.guard, tx.config_h.constellation,
                            tx.config_h.rate, tx.config_h.bandwidth, sampling_offset_ppm);
        end
      end

      if (last_sequence >= 0) begin
        if (gap_allowed && sequence_number <= last_sequence) begin
          fail($sformatf(
               "packet %0d after %0d: repeated or out of order", sequence_number, last_sequence));
        end
        // Whole packets dropped at the full FIFO leave a forward jump
        if (!gap_allowed && drops_allowed && sequence_number > last_sequence + 1) begin
          missing += int'(sequence_number - last_sequence - 1);
          drop_positions.push_back(delivered);
          if (collect) coverage().fifo(FIFO_EVENT_DROP);
        end else if (!gap_allowed && sequence_number != last_sequence + 1) begin
          fail($sformatf(
               "packet %0d after %0d: %s",
               sequence_number,
               last_sequence,
               (sequence_number > last_sequence) ? "packets lost" : "repeated or out of order"
               ));
        end
      end
      if (gap_allowed && last_sequence >= 0) gaps++;
      last_sequence = sequence_number;
      gap_allowed   = 1'b0;
    endfunction

    local function void report_difference(packet_t seen, packet_t expected);
      int unsigned shown = 0;
      for (int i = 0; i < PACKET_BYTES && shown < 4; i++) begin
        if (packet_byte(seen, i) != packet_byte(expected, i)) begin
          $display("  byte %0d: 0x%02h, expected 0x%02h", i, packet_byte(seen, i), packet_byte(
                   expected, i));
          shown++;
        end
      end
    endfunction

    function string summary();
      return $sformatf(
          "%0d packets delivered, %0d correct, %0d flagged, %0d missing, %0d errors, last %0d",
          delivered,
          correct,
          flagged,
          missing,
          errors,
          last_sequence
      );
    endfunction
  endclass

  // ===========================================================================
  // AXI4-Stream sink
  // ===========================================================================
  class cdm_ts_sink;
    virtual cdm_ts_if         vif;
    virtual cdm_pin_if        pins;
    cdm_scoreboard            scoreboard;
    cdm_rng                   rng;

    // Backpressure: ready with this chance, and now and then a long stall
    int unsigned              ready_percent       = 60;
    int unsigned              stall_per_mille     = 1;
    int unsigned              stall_max           = 3000;
    bit                       force_ready;
    bit                       force_stall;
    bit                       quiet;

    int unsigned              errors;
    int unsigned              bytes_taken;
    int unsigned              packets_taken;
    local byte unsigned       bytes          [$];
    local bit                 packet_flag;
    local bit                 pending;
    local logic         [7:0] pending_data;
    local logic               pending_last;
    local logic         [1:0] pending_user;
    local int unsigned        stall_left;

    function new(virtual cdm_ts_if vif, virtual cdm_pin_if pins, cdm_scoreboard scoreboard,
                 longint unsigned seed);
      this.vif = vif;
      this.pins = pins;
      this.scoreboard = scoreboard;
      rng = new(seed);
      errors = 0;
      bytes_taken = 0;
      packets_taken = 0;
      pending = 1'b0;
      stall_left = 0;
      force_ready = 1'b0;
      force_stall = 1'b0;
      quiet = 1'b0;
    endfunction

    function bit in_packet();
      return bytes.size() != 0;
    endfunction

    function int unsigned bytes_held();
      return bytes.size();
    endfunction

    // A packet cut by i_rst_n is lost by design
    function void reset();
      bytes.delete();
      pending = 1'b0;
    endfunction

    task automatic drive();
      vif.tready = 1'b0;
      forever begin
        @(negedge vif.clk);
        if (force_ready) begin
          vif.tready = 1'b1;
        end else if (force_stall) begin
          vif.tready = 1'b0;
        end else if (stall_left != 0) begin
          vif.tready = 1'b0;
          stall_left--;
        end else if (rng.below(1000) < stall_per_mille) begin
          stall_left = 1 + rng.below(stall_max);
          vif.tready = 1'b0;
        end else begin
          vif.tready = (rng.below(100) < ready_percent);
        end
      end
    endtask

    local function void fail(string message);
      errors++;
      if (quiet) $display("transport stream: %s", message);
      else $error("transport stream: %s", message);
    endfunction

    task automatic monitor();
      forever begin
        @(posedge vif.clk);
        if (pins.rst_n !== 1'b1) begin
          reset();
          continue;
        end

        // Held beat must stay put until taken
        if (pending) begin
          if (vif.tvalid !== 1'b1) fail("tvalid dropped before the byte was taken");
          else if (vif.tdata !== pending_data || vif.tlast !== pending_last ||
                   vif.tuser !== pending_user) begin
            fail("tdata, tlast or tuser changed while tready was low");
          end
        end
        pending = (vif.tvalid === 1'b1) && (vif.tready !== 1'b1);
        pending_data = vif.tdata;
        pending_last = vif.tlast;
        pending_user = vif.tuser;

        if (vif.tvalid === 1'b1 && vif.tready === 1'b1) take();
      end
    endtask

    local function void take();
      packet_t packet;
      byte unsigned second;
      bytes_taken++;
      if ($isunknown({vif.tdata, vif.tlast, vif.tuser})) fail("unknown value on a transfer");
      if (bytes.size() == 0) begin
        if (vif.tuser[0] !== 1'b1) fail("first byte without tuser[0]");
        if (vif.tdata !== SYNC_BYTE) fail($sformatf("first byte 0x%02h", vif.tdata));
        packet_flag = vif.tuser[1];
      end else begin
        if (vif.tuser[0] !== 1'b0) fail($sformatf("tuser[0] on byte %0d", bytes.size()));
        if (vif.tuser[1] !== packet_flag) fail("tuser[1] changed inside a packet");
      end
      if (vif.tlast !== (bytes.size() == PACKET_BYTES - 1)) begin
        fail($sformatf("tlast %b on byte %0d", vif.tlast, bytes.size()));
      end
      bytes.push_back(vif.tdata);
      if (bytes.size() == PACKET_BYTES || vif.tlast === 1'b1) begin
        if (bytes.size() == PACKET_BYTES) begin
          foreach (bytes[i]) packet[(PACKET_BYTES-1-i)*8+:8] = bytes[i];
          second = bytes[1];
          if (packet_flag && !second[7]) begin
            fail("flagged packet without the transport error indicator");
          end
          if (packet_flag) packet[(PACKET_BYTES-2)*8+7] = 1'b0;
          scoreboard.receive(packet, packet_flag);
          packets_taken++;
        end
        bytes.delete();
      end
    endfunction
  endclass

endpackage
