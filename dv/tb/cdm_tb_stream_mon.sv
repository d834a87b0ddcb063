// =============================================================================
// cdm_tb_stream_mon.sv : framing and descriptor checks on one boundary stream
// =============================================================================

module cdm_tb_stream_mon
  import cdm_pkg::*;
  import cdm_mon_pkg::*;
#(
    parameter string       NAME        = "stream",
    parameter int unsigned MIN_SPACING = 1,
    parameter beats_rule_e BEATS       = BEATS_ANY,
    parameter bit          HAS_DESC    = 1'b1,
    parameter bit          HAS_LAST    = 1'b1
) (
    input logic  i_clk,
    input logic  i_active,
    input logic  i_valid,
    input logic  i_first,
    input logic  i_last,
    input desc_t i_desc
);

  longint                  cycle;
  longint                  last_beat;
  bit                      in_symbol;
  int unsigned             beats_in_symbol;
  desc_t                   symbol_desc;
  bit                      have_seq;
  logic        [SEQ_W-1:0] previous_seq;
  int unsigned             reported;

  initial begin
    boundary_stats().add(NAME);
    cycle = 0;
    last_beat = -1;
    in_symbol = 1'b0;
    have_seq = 1'b0;
    reported = 0;
  end

  function automatic void fail(string message);
    boundary_stats().error(NAME);
    reported++;
    if (reported <= 4) $error("%s: %s", NAME, message);
  endfunction

  always @(posedge i_clk) begin
    cycle++;
    if (i_active !== 1'b1) begin
      in_symbol = 1'b0;
      have_seq  = 1'b0;
      last_beat = -1;
    end else if (i_valid === 1'b1) begin
      boundary_stats().beat(NAME, i_first === 1'b1);

      // Spacing
      if (last_beat >= 0 && cycle - last_beat < longint'(MIN_SPACING)) begin
        fail($sformatf("beats %0d clocks apart, minimum %0d", cycle - last_beat, MIN_SPACING));
      end
      last_beat = cycle;

      // Framing and descriptor
      if (i_first === 1'b1) begin
        if (in_symbol && HAS_LAST) fail("first beat inside a symbol");
        in_symbol = 1'b1;
        beats_in_symbol = 0;
        symbol_desc = i_desc;
        if (HAS_DESC) begin
          if (have_seq && !i_desc.seq_break && i_desc.seq != SEQ_W'(previous_seq + 1)) begin
            fail($sformatf("window %0d after %0d without seq_break", i_desc.seq, previous_seq));
          end
          previous_seq = i_desc.seq;
          have_seq = 1'b1;
        end
      end
      if (in_symbol) begin
        beats_in_symbol++;
        if (HAS_DESC && i_desc !== symbol_desc) fail("descriptor changed inside a symbol");
        if (HAS_LAST && i_last === 1'b1) begin
          if (BEATS != BEATS_ANY && beats_in_symbol != symbol_beats(BEATS, symbol_desc.mode)) begin
            fail($sformatf(
                 "%0d beats in a symbol, expected %0d",
                 beats_in_symbol,
                 symbol_beats(
                     BEATS, symbol_desc.mode
                 )
                 ));
          end
          in_symbol = 1'b0;
        end
      end else if (HAS_LAST) begin
        fail("beat outside a symbol");
      end
    end
  end

endmodule
