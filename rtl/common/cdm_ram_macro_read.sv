// =============================================================================
// cdm_ram_macro_read.sv : bank read select of tiled RAM macros
// =============================================================================

module cdm_ram_macro_read #(
    parameter int unsigned BANKS  = 2,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned WORD_W = 32
) (
    input  logic                         i_clk,
    input  logic                         i_read,
    input  logic [BANKS-1:0]             i_read_hit,
    input  logic                         i_load,
    input  logic [WIDTH-1:0]             i_load_data,
    input  logic [BANKS-1:0][WORD_W-1:0] i_bank_rdata,
    output logic [WIDTH-1:0]             o_rdata
);

  // ---------------------------------------------------------------------------
  // Read select and held word
  // ---------------------------------------------------------------------------
  // The macro output is used only in the clock after a macro read, because
  // the PDK does not state what it shows after a write or an idle clock. A
  // loaded word or the last output waits in held_r instead. One of read_hit_r
  // and held_r is always zero, so the output is a plain OR.
  logic [ BANKS-1:0] read_hit_r;
  logic [ WIDTH-1:0] held_r;
  logic [WORD_W-1:0] read_word;

  always_ff @(posedge i_clk) begin
    if (i_read) begin
      read_hit_r <= i_read_hit;
      held_r     <= '0;
    end else if (i_load) begin
      read_hit_r <= '0;
      held_r     <= i_load_data;
    end else begin
      read_hit_r <= '0;
      held_r     <= o_rdata;
    end
  end

  always_comb begin
    read_word = '0;
    for (int unsigned bank = 0; bank < BANKS; bank++) begin
      read_word = read_word | (i_bank_rdata[bank] & {WORD_W{read_hit_r[bank]}});
    end
  end

  assign o_rdata = read_word[WIDTH-1:0] | held_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (WORD_W >= WIDTH)
    else $error("cdm_ram_macro_read: macro word narrower than the array");
  end

  property p_read_or_load;
    @(posedge i_clk) !(i_read && i_load);
  endproperty
  a_read_or_load :
  assert property (p_read_or_load)
  else $error("cdm_ram_macro_read: macro read and held-word load together");

  property p_one_bank_read;
    @(posedge i_clk) i_read |-> $onehot0(
        i_read_hit
    );
  endproperty
  a_one_bank_read :
  assert property (p_one_bank_read)
  else $error("cdm_ram_macro_read: read hits more than one bank");
`endif

endmodule
