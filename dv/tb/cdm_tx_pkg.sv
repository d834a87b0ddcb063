// =============================================================================
// cdm_tx_pkg.sv : OFDM transmitter model and table sets
// =============================================================================

package cdm_tx_pkg;
  import cdm_pkg::*;

  localparam real PI = 3.14159265358979323846;
  localparam real PILOT_BOOST = 4.0 / 3.0;

  localparam int unsigned FORNEY_BRANCHES = 12;
  localparam int unsigned FORNEY_DEPTH = 17;
  localparam int unsigned PREROLL_BYTES = (FORNEY_BRANCHES - 1) * FORNEY_DEPTH * FORNEY_BRANCHES;
  localparam int unsigned RS_PARITY = CODEWORD_BYTES - PACKET_BYTES;
  localparam int unsigned PAYLOAD_START = 5;
  localparam byte unsigned SYNC_BYTE = 8'h47;
  localparam byte unsigned SYNC_BYTE_INVERTED = 8'hB8;

  localparam int unsigned TPS_FRAME_BITS = 68;

  typedef logic [PACKET_BYTES*8-1:0] packet_t;
  typedef bit tps_frame_t[TPS_FRAME_BITS];

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic int unsigned nu_of(mode_e mode);
    return (mode == MODE_2K) ? NU_2K : NU_8K;
  endfunction

  function automatic int unsigned k_of(mode_e mode);
    return (mode == MODE_2K) ? K_2K : K_8K;
  endfunction

  function automatic int unsigned nmax_of(mode_e mode);
    return (mode == MODE_2K) ? DATA_CELLS_2K : DATA_CELLS_8K;
  endfunction

  function automatic int unsigned guard_samples(mode_e mode, guard_e guard);
    return nu_of(mode) >> (5 - int'(guard));
  endfunction

  function automatic int unsigned bits_per_cell(const_e constellation);
    case (constellation)
      CONST_QPSK:  return 2;
      CONST_16QAM: return 4;
      default:     return 6;
    endcase
  endfunction

  function automatic real ask_norm(const_e constellation);
    case (constellation)
      CONST_QPSK:  return 2.0;
      CONST_16QAM: return 10.0;
      default:     return 42.0;
    endcase
  endfunction

  // Puncturing pattern, X row over Y row, X sent first at each step
  function automatic int unsigned puncture_period(rate_e rate);
    case (rate)
      RATE_1_2: return 1;
      RATE_2_3: return 2;
      RATE_3_4: return 3;
      RATE_5_6: return 5;
      default:  return 7;
    endcase
  endfunction

  function automatic bit puncture_x(rate_e rate, int unsigned step);
    logic [6:0] row;
    case (rate)
      RATE_1_2: row = 7'b0000001;
      RATE_2_3: row = 7'b0000001;
      RATE_3_4: row = 7'b0000101;
      RATE_5_6: row = 7'b0010101;
      default:  row = 7'b1010001;
    endcase
    return row[step];
  endfunction

  function automatic bit puncture_y(rate_e rate, int unsigned step);
    logic [6:0] row;
    case (rate)
      RATE_1_2: row = 7'b0000001;
      RATE_2_3: row = 7'b0000011;
      RATE_3_4: row = 7'b0000011;
      RATE_5_6: row = 7'b0001011;
      default:  row = 7'b0101111;
    endcase
    return row[step];
  endfunction

  function automatic int unsigned puncture_sent(rate_e rate);
    int unsigned sent = 0;
    for (int unsigned step = 0; step < puncture_period(rate); step++) begin
      sent += 32'(puncture_x(rate, step)) + 32'(puncture_y(rate, step));
    end
    return sent;
  endfunction

  function automatic string mode_name(mode_e mode);
    return (mode == MODE_2K) ? "2k" : "8k";
  endfunction

  function automatic string guard_name(guard_e guard);
    case (guard)
      GUARD_1_32: return "1/32";
      GUARD_1_16: return "1/16";
      GUARD_1_8:  return "1/8";
      default:    return "1/4";
    endcase
  endfunction

  function automatic string constellation_name(const_e constellation);
    case (constellation)
      CONST_QPSK:  return "qpsk";
      CONST_16QAM: return "16qam";
      default:     return "64qam";
    endcase
  endfunction

  function automatic string rate_name(rate_e rate);
    case (rate)
      RATE_1_2: return "1/2";
      RATE_2_3: return "2/3";
      RATE_3_4: return "3/4";
      RATE_5_6: return "5/6";
      default:  return "7/8";
    endcase
  endfunction

  function automatic int unsigned bandwidth_mhz(bandwidth_e bandwidth);
    return 8 - int'(bandwidth);
  endfunction

  function automatic byte unsigned packet_byte(packet_t packet, int unsigned index);
    return packet[(PACKET_BYTES-1-index)*8+:8];
  endfunction

  function automatic int unsigned packet_sequence(packet_t packet);
    return {
      packet_byte(packet, 1), packet_byte(packet, 2), packet_byte(packet, 3), packet_byte(packet, 4)
    };
  endfunction

  // ===========================================================================
  // Random numbers
  // ===========================================================================
  // Own generator so that a seed gives the same stream in every simulator
  class cdm_rng;
    local longint unsigned state;
    local bit have_spare;
    local real spare;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
      have_spare = 1'b0;
    endfunction

    function longint unsigned next64();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    // Uniform in (0, 1)
    function real uniform();
      longint unsigned top = next64() >> 11;
      return (real'(top) + 0.5) / 9007199254740992.0;
    endfunction

    function int unsigned below(int unsigned limit);
      return (limit == 0) ? 0 : int'(next64() % 64'(limit));
    endfunction

    function real gauss();
      real radius;
      real angle;
      if (have_spare) begin
        have_spare = 1'b0;
        return spare;
      end
      radius = $sqrt(-2.0 * $ln(uniform()));
      angle = 2.0 * PI * uniform();
      spare = radius * $sin(angle);
      have_spare = 1'b1;
      return radius * $cos(angle);
    endfunction
  endclass

  // ===========================================================================
  // TPS layout
  // ===========================================================================
  // Fields of the 67 TPS bits in the team's own layout, read from
  // tps_layout.txt. Bit array index i holds s(i), and s0 is the reference.
  class cdm_tps_layout;
    int unsigned first[string];
    int unsigned width[string];
    int unsigned value[string];
    int unsigned generator;

    function new(string path);
      int    handle;
      string line;
      string name;
      int    field_first;
      int    field_width;
      int    field_value;
      handle = $fopen(path, "r");
      if (handle == 0) $fatal(1, "cannot open %s", path);
      while ($fgets(line, handle) != 0) begin
        if (line.len() < 2 || line.substr(0, 1) == "//") continue;
        if ($sscanf(line, "%s %d %d %h", name, field_first, field_width, field_value) != 4)
          $fatal(1, "%s: cannot read %s", path, line);
        if (name == "generator") begin
          generator = field_value;
        end else begin
          first[name] = field_first;
          width[name] = field_width;
          value[name] = field_value;
        end
      end
      $fclose(handle);
      foreach (first[name]) begin
        if (first[name] < 1 || first[name] + width[name] > TPS_FRAME_BITS)
          $fatal(1, "%s: field %s outside s1 to s67", path, name);
      end
      if (!first.exists("sync") || first["sync"] != 1 || width["sync"] != TPS_SYNC_W)
        $fatal(1, "%s: the sync word must fill s1 to s16", path);
      if (!first.exists("parity") || width["parity"] != 14 || first["parity"] != 54)
        $fatal(1, "%s: the parity must fill s54 to s67", path);
      if (!first.exists("frame_number") || width["frame_number"] != 2)
        $fatal(1, "%s: frame_number must be two bits", path);
    endfunction

    function void put(ref bit bits[TPS_FRAME_BITS], input string name, input int unsigned field);
      for (int i = 0; i < width[name]; i++) bits[first[name]+i] = field[width[name]-1-i];
    endfunction

    function int unsigned get(const ref bit bits[TPS_FRAME_BITS], input string name);
      int unsigned field = 0;
      for (int i = 0; i < width[name]; i++) field = (field << 1) | 32'(bits[first[name]+i]);
      return field;
    endfunction

    // Parity of s1 to s53 from a shift register, as a transmitter forms it
    function logic [13:0] parity(const ref bit bits[TPS_FRAME_BITS]);
      logic [13:0] register = '0;
      bit          feedback;
      for (int i = 1; i < 54; i++) begin
        feedback = register[13] ^ bits[i];
        register = register << 1;
        if (feedback) register = register ^ generator[13:0];
      end
      return register;
    endfunction

    // Remainder of s1 to s67 divided by the generator, zero for a codeword
    function int unsigned syndrome(const ref bit bits[TPS_FRAME_BITS]);
      logic [14:0] remainder = '0;
      for (int i = 1; i < TPS_FRAME_BITS; i++) begin
        remainder = {remainder[13:0], bits[i]};
        if (remainder[14]) remainder = remainder ^ generator[14:0];
      end
      return 32'(remainder[13:0]);
    endfunction
  endclass

  // ===========================================================================
  // Table sets
  // ===========================================================================
  class cdm_tables;
    string directory;
    int cp_2k[$];
    int cp_8k[$];
    int tps_2k[$];
    int tps_8k[$];
    int hq_2k[$];
    int hq_8k[$];
    int perm_qpsk[$];
    int perm_16qam[$];
    int perm_64qam[$];
    int interp[$];
    int pilot_seed;
    int dispersal_seed;
    int tps_sync;
    cdm_tps_layout tps_layout;

    function new(string directory);
      int seeds[$];
      this.directory = directory;
      tps_layout = new({directory, "/tps_layout.txt"});
      read_hex("cp_2k", cp_2k);
      read_hex("cp_8k", cp_8k);
      read_hex("tps_2k", tps_2k);
      read_hex("tps_8k", tps_8k);
      read_hex("hq_2k", hq_2k);
      read_hex("hq_8k", hq_8k);
      read_hex("perm_qpsk", perm_qpsk);
      read_hex("perm_16qam", perm_16qam);
      read_hex("perm_64qam", perm_64qam);
      read_hex("interp_sets", interp);
      read_hex("seeds", seeds);
      if (seeds.size() != 3)
        $fatal(1, "%s/seeds.hex holds %0d lines, expected 3", directory, seeds.size());
      pilot_seed = seeds[0];
      dispersal_seed = seeds[1];
      tps_sync = seeds[2];
    endfunction

    function void read_hex(string name, ref int values[$]);
      string path = {directory, "/", name, ".hex"};
      int    handle;
      int    code;
      int    value;
      handle = $fopen(path, "r");
      if (handle == 0) $fatal(1, "cannot open %s", path);
      values.delete();
      while (!$feof(
          handle
      )) begin
        string line;
        code = $fgets(line, handle);
        if (code == 0) break;
        if (line.len() < 2 || line.substr(0, 1) == "//") continue;
        code = $sscanf(line, "%h", value);
        if (code != 1) $fatal(1, "%s: not a hex value: %s", path, line);
        values.push_back(value);
      end
      $fclose(handle);
      if (values.size() == 0) $fatal(1, "%s holds no value", path);
    endfunction

    function void continual(mode_e mode, ref int values[$]);
      values = (mode == MODE_2K) ? cp_2k : cp_8k;
    endfunction

    function void tps(mode_e mode, ref int values[$]);
      values = (mode == MODE_2K) ? tps_2k : tps_8k;
    endfunction

    function void hq(mode_e mode, ref int values[$]);
      values = (mode == MODE_2K) ? hq_2k : hq_8k;
    endfunction

    function void perm(const_e constellation, ref int values[$]);
      case (constellation)
        CONST_QPSK:  values = perm_qpsk;
        CONST_16QAM: values = perm_16qam;
        default:     values = perm_64qam;
      endcase
    endfunction

    // Cell type of carrier k in a symbol of frame index s
    function void cell_types(mode_e mode, int unsigned symbol, ref cell_e types[]);
      int cp_list[$];
      int tps_list[$];
      int unsigned count = k_of(mode);
      continual(mode, cp_list);
      tps(mode, tps_list);
      types = new[count];
      foreach (types[k]) types[k] = CELL_DATA;
      foreach (tps_list[i]) types[tps_list[i]] = CELL_TPS;
      foreach (cp_list[i]) types[cp_list[i]] = CELL_CONTINUAL;
      for (int unsigned k = 0; k < count; k++) begin
        if ((int'(k) - 3 * int'(symbol % 4)) % 12 == 0) types[k] = CELL_SCATTERED;
      end
    endfunction

    // Rule checks, one error per broken rule. A directed test of the checks
    // sets expect_broken, so a broken rule is only printed.
    bit expect_broken = 1'b0;

    function void broken(string message);
      if (expect_broken) $display("table check: %s", message);
      else $error("%s", message);
    endfunction

    function int check();
      int errors = 0;
      errors += check_positions(MODE_2K);
      errors += check_positions(MODE_8K);
      errors += check_permutation("hq_2k", hq_2k, DATA_CELLS_2K);
      errors += check_permutation("hq_8k", hq_8k, DATA_CELLS_8K);
      errors += check_permutation("perm_qpsk", perm_qpsk, BLOCK_CELLS * 2);
      errors += check_permutation("perm_16qam", perm_16qam, BLOCK_CELLS * 4);
      errors += check_permutation("perm_64qam", perm_64qam, BLOCK_CELLS * 6);
      if (pilot_seed <= 0 || pilot_seed >= (1 << PILOT_SEED_W)) begin
        broken($sformatf("pilot seed 0x%0h out of range", pilot_seed));
        errors++;
      end
      if (dispersal_seed <= 0 || dispersal_seed >= (1 << ED_SEED_W)) begin
        broken($sformatf("dispersal seed 0x%0h out of range", dispersal_seed));
        errors++;
      end
      return errors;
    endfunction

    function int check_positions(mode_e mode);
      int    cp_list[$];
      int    tps_list[$];
      int    errors = 0;
      int    classes[4];
      int    expected_cp = (mode == MODE_2K) ? CP_COUNT_2K : CP_COUNT_8K;
      int    expected_tps = (mode == MODE_2K) ? TPS_COUNT_2K : TPS_COUNT_8K;
      int    expected_class[4];
      cell_e types[];
      int    data;
      string name = mode_name(mode);

      continual(mode, cp_list);
      tps(mode, tps_list);
      if (mode == MODE_2K) expected_class = '{12, 11, 11, 11};
      else expected_class = '{45, 44, 44, 44};
      if (cp_list.size() != expected_cp) begin
        broken($sformatf("cp_%s: %0d entries, expected %0d", name, cp_list.size(), expected_cp));
        errors++;
      end
      if (tps_list.size() != expected_tps) begin
        broken($sformatf("tps_%s: %0d entries, expected %0d", name, tps_list.size(), expected_tps));
        errors++;
      end
      classes = '{0, 0, 0, 0};
      foreach (cp_list[i]) begin
        if (cp_list[i] % 3 != 0) begin
          broken($sformatf("cp_%s: entry %0d is not a multiple of 3", name, cp_list[i]));
          errors++;
        end else begin
          classes[(cp_list[i]%12)/3]++;
        end
        if (i > 0 && cp_list[i] <= cp_list[i-1]) begin
          broken($sformatf("cp_%s: not ascending at entry %0d", name, i));
          errors++;
        end
      end
      if (classes[0] != expected_class[0] || classes[1] != expected_class[1] ||
          classes[2] != expected_class[2] || classes[3] != expected_class[3]) begin
        broken($sformatf(
               "cp_%s: counts on k mod 12 = 0, 3, 6, 9 are %0d %0d %0d %0d",
               name,
               classes[0],
               classes[1],
               classes[2],
               classes[3]
               ));
        errors++;
      end
      foreach (tps_list[i]) begin
        if (tps_list[i] % 3 == 0) begin
          broken($sformatf("tps_%s: entry %0d is a multiple of 3", name, tps_list[i]));
          errors++;
        end
      end
      if (errors != 0) return errors;

      for (int unsigned phase = 0; phase < 4; phase++) begin
        cell_types(mode, phase, types);
        data = 0;
        foreach (types[k]) data += (types[k] == CELL_DATA);
        if (data != nmax_of(mode)) begin
          broken($sformatf("%s symbol phase %0d holds %0d data cells", name, phase, data));
          errors++;
        end
      end
      return errors;
    endfunction

    function int check_permutation(string name, ref int values[$], input int size);
      bit seen[];
      if (values.size() != size) begin
        broken($sformatf("%s: %0d entries, expected %0d", name, values.size(), size));
        return 1;
      end
      seen = new[size];
      foreach (values[i]) begin
        if (values[i] < 0 || values[i] >= size || seen[values[i]]) begin
          broken($sformatf("%s: not a permutation at entry %0d", name, i));
          return 1;
        end
        seen[values[i]] = 1'b1;
      end
      return 0;
    endfunction
  endclass

  // ===========================================================================
  // Transmitter settings
  // ===========================================================================
  class cdm_tx_config;
    mode_e mode = MODE_2K;
    guard_e guard = GUARD_1_4;
    bandwidth_e bandwidth = BW_8MHZ;
    const_e constellation = CONST_QPSK;
    rate_e rate = RATE_1_2;
    int unsigned payload_seed = 1;
    int unsigned tps_first_frame = 0;
    int unsigned skip_samples = 0;
    int unsigned pilot_seed;
    int unsigned dispersal_seed;
    int unsigned tps_sync;
    string tables_dir;
    cdm_tables tables;

    function new(cdm_tables tables);
      this.tables = tables;
      tables_dir = tables.directory;
      pilot_seed = tables.pilot_seed;
      dispersal_seed = tables.dispersal_seed;
      tps_sync = tables.tps_sync;
    endfunction

    function int unsigned nu();
      return nu_of(mode);
    endfunction

    function int unsigned ng();
      return guard_samples(mode, guard);
    endfunction

    function int unsigned carriers();
      return k_of(mode);
    endfunction

    function int unsigned coded_bits_per_symbol();
      return nmax_of(mode) * bits_per_cell(constellation);
    endfunction

    function int unsigned info_bits_per_symbol();
      return coded_bits_per_symbol() * puncture_period(rate) / puncture_sent(rate);
    endfunction

    function string describe();
      return $sformatf(
          "%s guard %s %0d MHz %s rate %s",
          mode_name(
              mode
          ),
          guard_name(
              guard
          ),
          bandwidth_mhz(
              bandwidth
          ),
          constellation_name(
              constellation
          ),
          rate_name(
              rate
          )
      );
    endfunction
  endclass

  // ===========================================================================
  // Reed-Solomon encoder, GF(256) with x^8+x^4+x^3+x^2+1
  // ===========================================================================
  class cdm_rs_encoder;
    local byte unsigned exp_table[512];
    local int log_table[256];
    local byte unsigned generator[RS_PARITY+1];

    function new();
      int value = 1;
      for (int i = 0; i < 255; i++) begin
        exp_table[i] = 8'(value);
        log_table[value] = i;
        value = value << 1;
        if ((value & 'h100) != 0) value = value ^ 'h11D;
      end
      for (int i = 255; i < 512; i++) exp_table[i] = exp_table[i-255];

      // Roots alpha^0 to alpha^15, coefficient of x^j in generator[j]
      foreach (generator[j]) generator[j] = 0;
      generator[0] = 1;
      for (int root = 0; root < RS_PARITY; root++) begin
        for (int j = root + 1; j > 0; j--) begin
          generator[j] = generator[j-1] ^ multiply(generator[j], exp_table[root]);
        end
        generator[0] = multiply(generator[0], exp_table[root]);
      end
    endfunction

    function byte unsigned multiply(byte unsigned a, byte unsigned b);
      if (a == 0 || b == 0) return 0;
      return exp_table[log_table[a]+log_table[b]];
    endfunction

    // Parity of a 188-byte message, first byte highest degree
    function void encode(ref byte unsigned message[PACKET_BYTES],
                         ref byte unsigned parity[RS_PARITY]);
      byte unsigned feedback;
      foreach (parity[i]) parity[i] = 0;
      for (int i = 0; i < PACKET_BYTES; i++) begin
        feedback = message[i] ^ parity[0];
        for (int j = 0; j < RS_PARITY - 1; j++) begin
          parity[j] = parity[j+1] ^ multiply(feedback, generator[RS_PARITY-1-j]);
        end
        parity[RS_PARITY-1] = multiply(feedback, generator[0]);
      end
    endfunction
  endclass

  // ===========================================================================
  // OFDM transmitter
  // ===========================================================================
  class cdm_ofdm_tx;
    cdm_tx_config config_h;

    // Transmitted packets, index = sequence number
    packet_t packets[$];

    // Outer coding state
    local cdm_rs_encoder rs;
    local byte unsigned dispersal_mask[PACKETS_PER_GROUP][PACKET_BYTES];
    local int unsigned payload_state;
    local byte unsigned coded[$];
    local longint coded_base;
    local longint forney_position;
    local bit info_bits[$];

    // Inner coding state
    local logic [5:0] encoder_state;
    local int perm_table[$];
    local int hq_table[$];
    local bit pilot_prbs[];
    local bit tps_bits[TPS_FRAME_BITS];
    local bit tps_differential;
    tps_frame_t tps_sent[$];

    // Modulator
    local real twiddle_re[];
    local real twiddle_im[];
    local real sample_re[$];
    local real sample_im[$];

    int unsigned symbol_count;
    int unsigned skipped_samples = 0;
    real mean_cell_power;

    // Data cells of the last symbols sent, ascending carrier, for MER checks
    localparam int unsigned HISTORY_SYMBOLS = 24;
    typedef real cell_values_t[];
    cell_values_t history_re[$];
    cell_values_t history_im[$];
    typedef int unsigned cell_words_t[];
    cell_words_t history_words[$];
    int unsigned history_symbol[$];
    bit last_serial[];
    bit info_history[$];

    function new(cdm_tx_config config_h);
      this.config_h = config_h;
      rs = new();
      build_dispersal_mask();
      payload_state = (config_h.payload_seed & 32'h7FFF_FFFF);
      if (payload_state == 0) payload_state = 1;
      coded_base = 0;
      forney_position = 64'(PREROLL_BYTES);
      encoder_state = '0;
      config_h.tables.perm(config_h.constellation, perm_table);
      config_h.tables.hq(config_h.mode, hq_table);
      build_pilot_prbs();
      build_twiddles();
      mean_cell_power = cell_power();
      symbol_count = 0;
    endfunction

    // -------------------------------------------------------------------------
    // Sequences
    // -------------------------------------------------------------------------
    local function void build_dispersal_mask();
      bit           [14:0] stages;
      bit                  out;
      byte unsigned        value;
      stages = config_h.dispersal_seed[14:0];
      for (int packet = 0; packet < PACKETS_PER_GROUP; packet++) begin
        for (int index = 0; index < PACKET_BYTES; index++) begin
          value = 0;
          if (index != 0 || packet != 0) begin
            for (int b = 0; b < 8; b++) begin
              out = stages[13] ^ stages[14];
              stages = {stages[13:0], out};
              value = {value[6:0], out};
            end
          end
          dispersal_mask[packet][index] = (index == 0) ? 8'h00 : value;
        end
      end
    endfunction

    local function void build_pilot_prbs();
      bit [10:0] stages;
      bit        feedback;
      stages = config_h.pilot_seed[10:0];
      pilot_prbs = new[config_h.carriers()];
      foreach (pilot_prbs[k]) begin
        pilot_prbs[k] = stages[10];
        feedback = stages[10] ^ stages[8];
        stages = {stages[9:0], feedback};
      end
    endfunction

    local function byte unsigned payload_byte();
      bit new_bit;
      byte unsigned value = 0;
      for (int b = 0; b < 8; b++) begin
        new_bit = payload_state[30] ^ payload_state[27];
        payload_state = {payload_state[30:0], new_bit} & 32'h7FFF_FFFF;
        value = {value[6:0], new_bit};
      end
      return value;
    endfunction

    // -------------------------------------------------------------------------
    // Outer coding
    // -------------------------------------------------------------------------
    local function void add_packet();
      byte unsigned message                                     [PACKET_BYTES];
      byte unsigned parity                                      [   RS_PARITY];
      packet_t      packet;
      int unsigned  sequence_number = packets.size();
      int unsigned  phase = sequence_number % PACKETS_PER_GROUP;

      message[0] = SYNC_BYTE;
      message[1] = sequence_number[31:24];
      message[2] = sequence_number[23:16];
      message[3] = sequence_number[15:8];
      message[4] = sequence_number[7:0];
      for (int i = PAYLOAD_START; i < PACKET_BYTES; i++) message[i] = payload_byte();
      foreach (message[i]) packet[(PACKET_BYTES-1-i)*8+:8] = message[i];
      packets.push_back(packet);

      for (int i = 1; i < PACKET_BYTES; i++) message[i] = message[i] ^ dispersal_mask[phase][i];
      message[0] = (phase == 0) ? SYNC_BYTE_INVERTED : SYNC_BYTE;
      rs.encode(message, parity);
      foreach (message[i]) coded.push_back(message[i]);
      foreach (parity[i]) coded.push_back(parity[i]);
    endfunction

    // Byte t of the interleaved stream comes from branch t mod 12, delayed by
    // branch * 204 bytes. The first PREROLL_BYTES never reach the air.
    local function byte unsigned forney_byte();
      longint branch = forney_position % 64'(FORNEY_BRANCHES);
      longint source = forney_position - branch * FORNEY_DEPTH * FORNEY_BRANCHES;
      byte unsigned value;
      while (coded_base + 64'(coded.size()) <= source) add_packet();
      value = coded[source-coded_base];
      forney_position++;
      while (coded_base < forney_position - 64'(PREROLL_BYTES) && coded.size() > 0) begin
        void'(coded.pop_front());
        coded_base++;
      end
      return value;
    endfunction

    // -------------------------------------------------------------------------
    // Inner coding
    // -------------------------------------------------------------------------
    local function void next_info_bit(output bit value);
      byte unsigned data;
      if (info_bits.size() == 0) begin
        data = forney_byte();
        for (int b = 7; b >= 0; b--) info_bits.push_back(data[b]);
      end
      value = info_bits.pop_front();
      info_history.push_back(value);
    endfunction

    local function void encode_symbol(ref bit serial[]);
      int unsigned       period = puncture_period(config_h.rate);
      int unsigned       steps = config_h.info_bits_per_symbol();
      int unsigned       position = 0;
      logic        [6:0] shift;
      bit                input_bit;
      bit                x;
      bit                y;

      serial = new[config_h.coded_bits_per_symbol()];
      for (int unsigned step = 0; step < steps; step++) begin
        next_info_bit(input_bit);
        shift = {encoder_state, input_bit};
        x = shift[0] ^ shift[1] ^ shift[2] ^ shift[3] ^ shift[6];
        y = shift[0] ^ shift[2] ^ shift[3] ^ shift[5] ^ shift[6];
        encoder_state = shift[5:0];
        if (puncture_x(config_h.rate, step % period)) begin
          serial[position] = x;
          position++;
        end
        if (puncture_y(config_h.rate, step % period)) begin
          serial[position] = y;
          position++;
        end
      end
      if (position != serial.size())
        $fatal(1, "puncturing filled %0d of %0d bits", position, serial.size());
    endfunction

    local function real gray_level(int unsigned word, int unsigned first, int unsigned width);
      int unsigned index = 0;
      bit running = 0;
      for (int unsigned m = 0; m < width / 2; m++) begin
        running = running ^ word[first+2*m];
        index   = (index << 1) | 32'(running);
      end
      return real'(2 * int'(index) - ((1 << (width / 2)) - 1));
    endfunction

    // Frame f of the transmission carries frame number f + tps_first_frame
    local function void build_tps_bits(int unsigned frame);
      cdm_tps_layout layout = config_h.tables.tps_layout;
      int unsigned   number = frame + config_h.tps_first_frame;
      logic   [15:0] sync = (number % 2 == 0) ? config_h.tps_sync[15:0] : ~config_h.tps_sync[15:0];
      foreach (tps_bits[i]) tps_bits[i] = 0;
      foreach (layout.value[name]) layout.put(tps_bits, name, layout.value[name]);
      layout.put(tps_bits, "sync", 32'(sync));
      layout.put(tps_bits, "mode", 32'(config_h.mode));
      layout.put(tps_bits, "guard", 32'(config_h.guard));
      layout.put(tps_bits, "constellation", 32'(config_h.constellation));
      layout.put(tps_bits, "rate", 32'(config_h.rate));
      layout.put(tps_bits, "frame_number", number % 4);
      layout.put(tps_bits, "parity", 32'(layout.parity(tps_bits)));
      tps_sent.push_back(tps_bits);
    endfunction

    // Mean power over the four pilot phases, as the noise reference
    local function real cell_power();
      cell_e types[];
      real total = 0.0;
      for (int phase = 0; phase < 4; phase++) begin
        config_h.tables.cell_types(config_h.mode, phase, types);
        foreach (types[k]) begin
          if (types[k] == CELL_SCATTERED || types[k] == CELL_CONTINUAL) begin
            total += PILOT_BOOST * PILOT_BOOST;
          end else begin
            total += 1.0;
          end
        end
      end
      return total / (4.0 * config_h.carriers());
    endfunction

    // Cells of the next symbol, carrier k in cell_re[k] and cell_im[k]
    function void build_symbol(ref real cell_re[], ref real cell_im[], ref cell_e types[]);
      int unsigned index = symbol_count % SYMBOLS_PER_FRAME;
      int unsigned width = bits_per_cell(config_h.constellation);
      int unsigned nmax = nmax_of(config_h.mode);
      int unsigned block_bits = BLOCK_CELLS * width;
      real         scale = 1.0 / $sqrt(ask_norm(config_h.constellation));
      bit          serial                                                [];
      int unsigned words                                                 [];
      int unsigned ordered                                               [];
      int unsigned q;
      real         tps_value;

      if (index == 0) begin
        build_tps_bits(symbol_count / SYMBOLS_PER_FRAME);
        tps_differential = 0;
      end else begin
        tps_differential = tps_differential ^ tps_bits[index];
      end

      // Bit interleaving
      encode_symbol(serial);
      last_serial = serial;
      words = new[nmax];
      for (int unsigned data_cell = 0; data_cell < nmax; data_cell++) begin
        int unsigned block = data_cell / BLOCK_CELLS;
        int unsigned slot = data_cell % BLOCK_CELLS;
        words[data_cell] = 0;
        for (int unsigned i = 0; i < width; i++) begin
          words[data_cell][i] = serial[block*block_bits+perm_table[slot*width+i]];
        end
      end

      // Symbol interleaving
      ordered = new[nmax];
      for (int unsigned j = 0; j < nmax; j++) begin
        if (index % 2 == 0) ordered[hq_table[j]] = words[j];
        else ordered[j] = words[hq_table[j]];
      end

      // Cells
      config_h.tables.cell_types(config_h.mode, index, types);
      cell_re = new[config_h.carriers()];
      cell_im = new[config_h.carriers()];
      q = 0;
      tps_value = tps_differential ? -1.0 : 1.0;
      foreach (types[k]) begin
        case (types[k])
          CELL_DATA: begin
            cell_re[k] = gray_level(ordered[q], 0, width) * scale;
            cell_im[k] = gray_level(ordered[q], 1, width) * scale;
            q++;
          end
          CELL_TPS: begin
            cell_re[k] = pilot_prbs[k] ? -tps_value : tps_value;
            cell_im[k] = 0.0;
          end
          default: begin
            cell_re[k] = pilot_prbs[k] ? -PILOT_BOOST : PILOT_BOOST;
            cell_im[k] = 0.0;
          end
        endcase
      end
      if (q != nmax) $fatal(1, "symbol %0d holds %0d data cells", symbol_count, q);
      keep_history(cell_re, cell_im, types, ordered);
      symbol_count++;
    endfunction

    local function void keep_history(ref real cell_re[], ref real cell_im[], ref cell_e types[],
                                     ref int unsigned words[]);
      cell_values_t data_re = new[nmax_of(config_h.mode)];
      cell_values_t data_im = new[nmax_of(config_h.mode)];
      int unsigned  q = 0;
      foreach (types[k]) begin
        if (types[k] == CELL_DATA) begin
          data_re[q] = cell_re[k];
          data_im[q] = cell_im[k];
          q++;
        end
      end
      history_re.push_back(data_re);
      history_im.push_back(data_im);
      history_words.push_back(words);
      history_symbol.push_back(symbol_count);
      if (history_symbol.size() > HISTORY_SYMBOLS) begin
        void'(history_words.pop_front());
        void'(history_re.pop_front());
        void'(history_im.pop_front());
        void'(history_symbol.pop_front());
      end
    endfunction

    // -------------------------------------------------------------------------
    // Modulator
    // -------------------------------------------------------------------------
    local function void build_twiddles();
      int unsigned n = config_h.nu();
      twiddle_re = new[n / 2];
      twiddle_im = new[n / 2];
      foreach (twiddle_re[m]) begin
        twiddle_re[m] = $cos(2.0 * PI * m / n);
        twiddle_im[m] = $sin(2.0 * PI * m / n);
      end
    endfunction

    // In-place inverse transform without scaling
    local function void inverse_fft(ref real re[], ref real im[]);
      int unsigned n = re.size();
      int unsigned j = 0;
      int unsigned half;
      int unsigned stride;
      real         swap;
      real         product_re;
      real         product_im;
      for (int unsigned i = 1; i < n; i++) begin
        int unsigned bit_mask = n >> 1;
        while ((j & bit_mask) != 0) begin
          j = j ^ bit_mask;
          bit_mask = bit_mask >> 1;
        end
        j = j ^ bit_mask;
        if (i < j) begin
          swap  = re[i];
          re[i] = re[j];
          re[j] = swap;
          swap  = im[i];
          im[i] = im[j];
          im[j] = swap;
        end
      end
      for (int unsigned length = 2; length <= n; length = length << 1) begin
        half   = length / 2;
        stride = n / length;
        for (int unsigned start = 0; start < n; start += length) begin
          for (int unsigned m = 0; m < half; m++) begin
            int unsigned top = start + m;
            int unsigned bottom = top + half;
            product_re = re[bottom] * twiddle_re[m*stride] - im[bottom] * twiddle_im[m*stride];
            product_im = re[bottom] * twiddle_im[m*stride] + im[bottom] * twiddle_re[m*stride];
            re[bottom] = re[top] - product_re;
            im[bottom] = im[top] - product_im;
            re[top] = re[top] + product_re;
            im[top] = im[top] + product_im;
          end
        end
      end
    endfunction

    local function void modulate_symbol();
      real         cell_re                       [];
      real         cell_im                       [];
      cell_e       types                         [];
      real         re                            [];
      real         im                            [];
      int unsigned n = config_h.nu();
      int unsigned ng = config_h.ng();
      int unsigned count = config_h.carriers();
      real         scale = 1.0 / $sqrt(real'(n));

      build_symbol(cell_re, cell_im, types);
      re = new[n];
      im = new[n];
      foreach (re[i]) begin
        re[i] = 0.0;
        im[i] = 0.0;
      end
      for (int unsigned k = 0; k < count; k++) begin
        int unsigned bin = (k + n - (count - 1) / 2) % n;
        re[bin] = cell_re[k];
        im[bin] = cell_im[k];
      end
      inverse_fft(re, im);
      for (int unsigned i = n - ng; i < n; i++) begin
        sample_re.push_back(re[i] * scale);
        sample_im.push_back(im[i] * scale);
      end
      for (int unsigned i = 0; i < n; i++) begin
        sample_re.push_back(re[i] * scale);
        sample_im.push_back(im[i] * scale);
      end
    endfunction

    // Next baseband sample, unit power per cell
    // The first skip_samples of the transmission are never sent, which sets
    // the start phase of the ADC stream within a symbol
    function void next_sample(output real re, output real im);
      if (sample_re.size() == 0) modulate_symbol();
      while (skipped_samples < config_h.skip_samples) begin
        if (sample_re.size() == 0) modulate_symbol();
        void'(sample_re.pop_front());
        void'(sample_im.pop_front());
        skipped_samples++;
      end
      if (sample_re.size() == 0) modulate_symbol();
      re = sample_re.pop_front();
      im = sample_im.pop_front();
    endfunction

    function int unsigned symbol_samples();
      return config_h.nu() + config_h.ng();
    endfunction
  endclass

endpackage
