// =============================================================================
// cdm_outer_sync.sv : sync byte search, byte alignment and group counter
// =============================================================================

module cdm_outer_sync
  import cdm_pkg::*;
  import cdm_outer_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_flush,
    input  logic                       i_bit_valid,
    input  bit_beat_t                  i_bit,
    input  logic      [           3:0] i_sync_confirm,
    input  logic      [   OTHER_W-1:0] i_sync_other,
    input  logic      [HOLD_REG_W-1:0] i_sync_hold,
    output logic                       o_byte_valid,
    output logic      [           7:0] o_byte,
    output logic                       o_byte_first,
    output logic                       o_byte_erase,
    output logic                       o_lock_start,
    output logic                       o_move_start,
    output logic      [   GROUP_W-1:0] o_group,
    output logic                       o_group_valid,
    output logic                       o_doubt,
    output logic                       o_lock
);

  localparam int unsigned HUNT_W = $bits(hunt_entry_t);

  // Packet counter step on one sync byte. The first 0xB8 phases the counter,
  // and a second 0xB8 eight packets later confirms it. Until then a 0xB8 off
  // the counter's group start phases it again, so one 0x47 corrupted into
  // 0xB8 never reaches the output. A confirmed counter is never moved.
  function automatic group_state_t group_step(input group_state_t state, input logic inverted);
    group_state_t next;
    next       = state;
    next.count = state.phased ? state.count + 1'b1 : '0;
    if (inverted && !state.confirmed) begin
      next.phased    = 1'b1;
      next.confirmed = state.phased && (next.count == '0);
      next.count     = '0;
    end
    return next;
  endfunction

  // ---------------------------------------------------------------------------
  // Bit window
  // ---------------------------------------------------------------------------
  logic [6:0] window_r;
  logic [7:0] window_nxt;
  logic       is_sync;
  logic       is_inverted;

  assign window_nxt  = {window_r, i_bit.bit_value};
  assign is_inverted = (window_nxt == SYNC_BYTE_INVERTED);
  assign is_sync     = (window_nxt == SYNC_BYTE) || is_inverted;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      window_r <= '0;
    end else if (i_bit_valid) begin
      window_r <= window_nxt[6:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Hunting position
  // ---------------------------------------------------------------------------
  // The search runs on every bit, also while sync is held. The first pass
  // after a restart reads stale entries, so they count as empty until the
  // position counter wraps once.
  logic                            locked_r;
  logic                            locked_nxt;
  logic         [PACKET_BIT_W-1:0] position_r;
  logic         [PACKET_BIT_W-1:0] position_nxt;
  logic                            first_pass_r;
  logic                            first_pass_nxt;
  logic                            hunt_restart;
  logic                            hunting;
  logic                            lose_lock;
  logic                            gain_lock;
  logic                            track;
  logic                            sync_slot;
  logic                            expected;
  group_state_t                    group_r;
  group_state_t                    group_nxt;

  assign hunting      = i_bit_valid;
  assign hunt_restart = i_bit_valid && i_bit.restart;

  always_comb begin
    position_nxt   = position_r;
    first_pass_nxt = first_pass_r;
    if (i_bit_valid) begin
      if (32'(position_r) == PACKET_BITS - 1) begin
        position_nxt   = '0;
        first_pass_nxt = 1'b0;
      end else begin
        position_nxt = position_r + 1'b1;
      end
    end
    if (hunt_restart) begin
      position_nxt   = PACKET_BIT_W'(1);
      first_pass_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      position_r   <= '0;
      first_pass_r <= 1'b1;
    end else begin
      position_r   <= position_nxt;
      first_pass_r <= first_pass_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Hunting memory
  // ---------------------------------------------------------------------------
  logic                           visit_r;
  logic        [PACKET_BIT_W-1:0] visit_addr_r;
  logic                           visit_sync_r;
  logic                           visit_inverted_r;
  logic                           visit_fresh_r;
  logic                           visit_free_r;
  logic                           visit_other_r;
  logic                           visit_kept_r;
  logic                           visit_misplaced_r;
  logic        [PACKET_BIT_W-1:0] visit_addr;
  logic                           visit_fresh;
  hunt_entry_t                    entry_read;
  hunt_entry_t                    entry_old;
  hunt_entry_t                    entry_new;
  logic        [      HUNT_W-1:0] entry_rdata;

  // A window is whole from the eighth bit after a restart
  assign visit_addr  = i_bit.restart ? '0 : position_r;
  assign visit_fresh = i_bit.restart || first_pass_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      visit_r           <= 1'b0;
      visit_addr_r      <= '0;
      visit_sync_r      <= 1'b0;
      visit_inverted_r  <= 1'b0;
      visit_fresh_r     <= 1'b0;
      visit_free_r      <= 1'b0;
      visit_other_r     <= 1'b0;
      visit_kept_r      <= 1'b0;
      visit_misplaced_r <= 1'b0;
    end else begin
      visit_r           <= hunting;
      visit_addr_r      <= visit_addr;
      visit_sync_r      <= is_sync && !(visit_fresh && visit_addr < PACKET_BIT_W'(7));
      visit_inverted_r  <= is_inverted;
      visit_fresh_r     <= visit_fresh;
      visit_free_r      <= !locked_r || i_bit.restart;
      visit_other_r     <= track && !sync_slot;
      visit_kept_r      <= track && sync_slot;
      visit_misplaced_r <= track && sync_slot && is_inverted && !expected;
    end
  end

  // enables held off in reset, whatever the start state
  cdm_ram_1r1w #(
      .DEPTH(PACKET_BITS),
      .WIDTH(HUNT_W)
  ) u_hunt_ram (
      .i_clk  (i_clk),
      .i_we   (visit_r && i_rst_n),
      .i_waddr(visit_addr_r),
      .i_wdata(entry_new),
      .i_re   (hunting && i_rst_n),
      .i_raddr(visit_addr),
      .o_rdata(entry_rdata)
  );

  assign entry_read = hunt_entry_t'(entry_rdata);
  assign entry_old  = visit_fresh_r ? '0 : entry_read;

  // A 0xB8 off the kept group start steps the kept position's entry as if
  // it were not confirmed, so a group phase that has moved is found again.
  group_state_t entry_group;

  always_comb begin
    entry_group = entry_old.group;
    if (visit_misplaced_r) begin
      entry_group.confirmed = 1'b0;
    end
  end

  always_comb begin
    entry_new = '0;
    if (visit_sync_r) begin
      entry_new.run   = (32'(entry_old.run) == RUN_MAX) ? entry_old.run : entry_old.run + 1'b1;
      entry_new.group = group_step(entry_group, visit_inverted_r);
    end
  end

  // Lock on the sync byte that completes the confirmation run, and count the
  // same event at any other phase while sync is held
  logic [3:0] confirm_limit;
  logic       confirmed_run;
  logic       other_confirm;
  logic       move_phase;
  logic       move_byte;

  assign confirm_limit = (i_sync_confirm == '0) ? 4'd1 : i_sync_confirm;
  assign confirmed_run = visit_r && visit_sync_r && (entry_new.run >= confirm_limit);
  assign gain_lock = confirmed_run && visit_free_r;
  assign other_confirm = confirmed_run && entry_new.group.confirmed
      && (visit_other_r || (visit_kept_r && (entry_new.group.count != group_r.count)));

  // ---------------------------------------------------------------------------
  // Held sync
  // ---------------------------------------------------------------------------
  logic [PACKET_BIT_W-1:0] packet_bit_r;
  logic [PACKET_BIT_W-1:0] packet_bit_nxt;
  logic [      HOLD_W-1:0] miss_r;
  logic [      HOLD_W-1:0] miss_nxt;
  logic [      HOLD_W-1:0] hold_limit;
  logic [     OTHER_W-1:0] other_r;
  logic [     OTHER_W-1:0] other_limit;
  logic                    byte_done;
  logic                    expect_inverted;
  logic                    hold_lost;
  logic                    byte_valid_nxt;
  logic                    byte_first_nxt;
  logic                    byte_erase_nxt;
  logic                    lock_start_nxt;
  logic                    move_start_nxt;
  logic [             7:0] byte_nxt;

  assign hold_limit  = (i_sync_hold == '0) ? HOLD_W'(1 << HOLD_LSB_W) : {i_sync_hold, HOLD_LSB_W'(0)};
  assign other_limit = (i_sync_other == '0) ? OTHER_W'(1) : i_sync_other;

  // The confirmation that reaches the limit moves sync to its phase at once.
  // The kept position's own sync byte has already been passed on, so only a
  // move elsewhere passes the new sync byte and cuts the packet in progress.
  assign move_phase = other_confirm && locked_r
      && ((OTHER_W + 1)'(other_r) + 1'b1 >= (OTHER_W + 1)'(other_limit));
  assign move_byte = move_phase && !visit_kept_r;

  assign track = i_bit_valid && !i_bit.restart && locked_r;

  always_comb begin
    packet_bit_nxt = packet_bit_r;
    if (32'(packet_bit_r) == PACKET_BITS - 1) begin
      packet_bit_nxt = '0;
    end else begin
      packet_bit_nxt = packet_bit_r + 1'b1;
    end
  end

  assign sync_slot = (packet_bit_nxt == PACKET_BIT_W'(7));
  assign byte_done = (packet_bit_nxt[2:0] == 3'd7);

  // At the kept position only the byte the confirmed counter expects is a
  // sync byte, so a random 0x47 or 0xB8 in a dead phase keeps no sync.
  assign expect_inverted = group_r.count == GROUP_W'(7);
  assign expected = group_r.confirmed ? (window_nxt == (expect_inverted ? SYNC_BYTE_INVERTED : SYNC_BYTE))
                                      : is_sync;

  assign hold_lost = !expected && (miss_r + 1'b1 >= hold_limit);
  assign lose_lock = track && sync_slot && hold_lost;

  always_comb begin
    locked_nxt     = locked_r;
    miss_nxt       = miss_r;
    group_nxt      = group_r;
    byte_valid_nxt = 1'b0;
    byte_first_nxt = 1'b0;
    byte_erase_nxt = i_bit.near_erase;
    lock_start_nxt = 1'b0;
    move_start_nxt = 1'b0;
    byte_nxt       = window_nxt;

    if (track) begin
      if (sync_slot) begin
        group_nxt      = group_step(group_r, is_inverted);
        miss_nxt       = expected ? '0 : miss_r + 1'b1;
        byte_first_nxt = 1'b1;
      end
      byte_valid_nxt = byte_done && !lose_lock;
    end

    // Lock is decided one clock after the bit, before the next bit can arrive
    if (gain_lock) begin
      locked_nxt     = 1'b1;
      miss_nxt       = '0;
      group_nxt      = entry_new.group;
      byte_valid_nxt = 1'b1;
      byte_first_nxt = 1'b1;
      byte_erase_nxt = 1'b0;
      lock_start_nxt = 1'b1;
      byte_nxt       = visit_inverted_r ? SYNC_BYTE_INVERTED : SYNC_BYTE;
    end

    // A move keeps sync, the fill and the deinterleaver contents
    if (move_phase) begin
      miss_nxt  = '0;
      group_nxt = entry_new.group;
    end
    if (move_byte) begin
      byte_valid_nxt = 1'b1;
      byte_first_nxt = 1'b1;
      byte_erase_nxt = 1'b0;
      move_start_nxt = 1'b1;
      byte_nxt       = visit_inverted_r ? SYNC_BYTE_INVERTED : SYNC_BYTE;
    end

    if (lose_lock || (i_bit_valid && i_bit.restart)) begin
      locked_nxt = 1'b0;
    end
  end

  // A 0xB8 that the confirmed counter does not expect and a 0x47 at a group
  // start, with no expected 0xB8 of a group start since either, mean that the
  // group phase has moved under a kept bit position. Codewords leave flagged
  // while both are seen. A move at the kept position leaves them set, because
  // its sync byte has already left with the old counter, and the next
  // expected 0xB8 clears them.
  logic kept_confirmed;
  logic good_start;
  logic wrong_start;
  logic misplaced;
  logic seen_misplaced_r;
  logic seen_wrong_start_r;

  assign kept_confirmed = track && sync_slot && group_r.confirmed;
  assign good_start     = kept_confirmed && expect_inverted && expected;
  assign wrong_start    = kept_confirmed && expect_inverted && (window_nxt == SYNC_BYTE);
  assign misplaced      = kept_confirmed && is_inverted && !expected;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || gain_lock || move_byte || !locked_nxt || good_start) begin
      seen_misplaced_r   <= 1'b0;
      seen_wrong_start_r <= 1'b0;
    end else begin
      if (misplaced) begin
        seen_misplaced_r <= 1'b1;
      end
      if (wrong_start) begin
        seen_wrong_start_r <= 1'b1;
      end
    end
  end

  assign o_doubt = seen_misplaced_r && seen_wrong_start_r;

  // Confirmations of other phases, saturating
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush || gain_lock || move_phase || hunt_restart) begin
      other_r <= '0;
    end else if (other_confirm && (other_r != '1)) begin
      other_r <= other_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      locked_r     <= 1'b0;
      packet_bit_r <= '0;
      miss_r       <= '0;
      group_r      <= '0;
      o_byte_valid <= 1'b0;
      o_byte_first <= 1'b0;
      o_byte_erase <= 1'b0;
      o_lock_start <= 1'b0;
      o_move_start <= 1'b0;
      o_byte       <= '0;
    end else begin
      locked_r     <= locked_nxt;
      miss_r       <= miss_nxt;
      group_r      <= group_nxt;
      o_byte_valid <= byte_valid_nxt;
      o_byte_first <= byte_first_nxt;
      o_byte_erase <= byte_erase_nxt;
      o_lock_start <= lock_start_nxt;
      o_move_start <= move_start_nxt;
      o_byte       <= byte_nxt;
      if (gain_lock || move_byte) begin
        packet_bit_r <= PACKET_BIT_W'(7);
      end else if (track) begin
        packet_bit_r <= packet_bit_nxt;
      end
    end
  end

  assign o_group       = group_r.count;
  assign o_group_valid = group_r.confirmed;
  assign o_lock        = locked_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The hunting memory is read and written back before the next bit
  property p_bit_spacing;
    @(posedge i_clk) disable iff (!i_rst_n) i_bit_valid |=> !i_bit_valid [* 3];
  endproperty
  a_bit_spacing :
  assert property (p_bit_spacing)
  else $error("cdm_outer_sync: decoded bits closer than 4 clocks");

  property p_no_lock_while_locked;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) gain_lock |-> !locked_r;
  endproperty
  a_no_lock_while_locked :
  assert property (p_no_lock_while_locked)
  else $error("cdm_outer_sync: lock decided while already locked");

  property p_lock_on_sync_byte;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) o_lock_start |-> o_byte_first && o_byte_valid
        && (o_byte == SYNC_BYTE || o_byte == SYNC_BYTE_INVERTED);
  endproperty
  a_lock_on_sync_byte :
  assert property (p_lock_on_sync_byte)
  else $error("cdm_outer_sync: lock start is not a sync byte");

  // A confirmed counter advances by one packet and is never moved
  property p_confirmed_counter_runs;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) track && sync_slot && group_r.confirmed
        |=> group_r.confirmed && (group_r.count == $past(
        group_r.count
    ) + 1'b1);
  endproperty
  a_confirmed_counter_runs :
  assert property (p_confirmed_counter_runs)
  else $error("cdm_outer_sync: confirmed packet counter moved");

  property p_miss_bounded;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) 32'(miss_r) <= (1 << HOLD_W) - (1 << HOLD_LSB_W);
  endproperty
  a_miss_bounded :
  assert property (p_miss_bounded)
  else $error("cdm_outer_sync: miss count past the largest hold");

  property p_other_saturates;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) other_r == '1 && !gain_lock && !move_phase
        && !hunt_restart |=> other_r == '1;
  endproperty
  a_other_saturates :
  assert property (p_other_saturates)
  else $error("cdm_outer_sync: confirmation count wrapped");

  property p_no_confirm_at_kept;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) track && sync_slot |=> !visit_other_r;
  endproperty
  a_no_confirm_at_kept :
  assert property (p_no_confirm_at_kept)
  else $error("cdm_outer_sync: kept position counted as another phase");

  // A move never meets a bit, a gain or a loss of sync
  property p_move_while_held;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) move_phase |-> locked_r && !i_bit_valid
        && !gain_lock && !lose_lock;
  endproperty
  a_move_while_held :
  assert property (p_move_while_held)
  else $error("cdm_outer_sync: phase moved outside held sync");

  // The kept position keeps its distance to the search position while held,
  // except at a move
  logic [PACKET_BIT_W-1:0] kept_offset;

  assign kept_offset = (position_r >= packet_bit_r) ? position_r - packet_bit_r
                                                    : PACKET_BIT_W'(32'(position_r) + PACKET_BITS - 32'(packet_bit_r));

  property p_kept_position;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush) $past(
        i_rst_n
    ) && locked_r && $past(
        locked_r
    ) && !$past(
        move_byte
    ) |-> kept_offset == $past(
        kept_offset
    );
  endproperty
  a_kept_position :
  assert property (p_kept_position)
  else $error("cdm_outer_sync: kept position moved while sync is held");
`endif

endmodule
