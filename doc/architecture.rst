==========================================
Chertsey-DEMOD Architecture
==========================================

1. Design
=========

Chertsey-DEMOD is one DVB-T-class demodulator channel. Real IF samples enter
at 256/7 MHz and leave as 188-byte transport packets on AXI4-Stream. The
whole block runs in one clock domain at 2304/7 MHz (329.142857 MHz) with one
synchronous active-low reset. It follows the split between inner and outer
receiver of the reference chapter (OFDM for Digital Broadcasting
Applications, section 3.3.1). The inner receiver synchronizes, transforms and
estimates the channel. The outer receiver equalizes, demaps and decodes.

Acquisition runs once after reset, retune or loss of lock and then hands over
to tracking. Every symbol carries a descriptor that travels beside its data,
so no unit reads mode, guard, constellation or code rate from a live register
while it processes a symbol, and a retune never mixes two configurations in
one symbol.

The units below sit under the top module ``cdm_demod``.

.. table:: Units

   ===================================  ==============  =====================================================
   Unit                                 Module          Function
   ===================================  ==============  =====================================================
   Front end                            ``cdm_fe``      DC removal, fs/4 mix, half-band, Farrow, channel
                                                        filter, tuner AGC, in-band gain, NCO shifter
   Acquisition                          ``cdm_acq``     Cyclic-prefix correlator, integer offset search
   FFT                                  ``cdm_fft``     Memory-based 2K/8K radix-4/2 transform
   Tracking                             ``cdm_trk``     Window generator, pilot pre-pass, rotator, loops
   Channel estimator                    ``cdm_chest``   Pilot phase, time and frequency interpolation
   Equalizer and measurement            ``cdm_eqm``     One-tap equalizer, CSI, MER, capture
   TPS and frame                        ``cdm_tps``     Differential TPS decoding, frame sync
   Symbol deinterleaver and demapper    ``cdm_sdm``     Symbol and bit deinterleaving, soft metrics,
                                                        depuncturing
   Viterbi                              ``cdm_vit``     64-state decoder, re-encoder for channel BER
   Outer decoder                        ``cdm_outer``   Sync search, Forney, RS(204,188), descrambler,
                                                        packet FIFO
   Control                              ``cdm_ctrl``    APB4 registers, tables, lock state machine,
                                                        interrupts
   ===================================  ==============  =====================================================

The shared types, widths and constants are in ``cdm_pkg``. Memories are
instantiated through ``cdm_ram_sp`` (one port) and ``cdm_ram_1r1w`` (one read
and one write port). A common CORDIC (``cdm_cordic``), reciprocal
(``cdm_recip``) and synchronous FIFO (``cdm_fifo``) are instantiated where
needed.

2. Rates and clock budget
=========================

All rates are exact multiples of the 64/7 MHz baseband rate of an 8 MHz
channel. The table gives clocks per sample.

.. table:: Clocks per sample

   ============================================  =====  =====  =====  =====
   Point                                         8 MHz  7 MHz  6 MHz  5 MHz
   ============================================  =====  =====  =====  =====
   ADC, real                                     9      9      9      9
   After fs/4 mix and half-band, 128/7 MHz       18     18     18     18
   Farrow output, twice the baseband rate        18     20.57  24     28.8
   Baseband rate after the channel filter        36     41.14  48     57.6
   ============================================  =====  =====  =====  =====

The sampling loop trims the Farrow rate by up to ±100 ppm, and the Farrow can
emit two outputs for one input. Every unit at the Farrow output rate accepts a
sample every 16 clocks (``FARROW_SLOT``), and every unit at the baseband rate
a sample every 32 clocks (``BB_SLOT``), with no loss.

From the FFT output on, carriers move in slots of 32 clocks
(``CARRIER_SLOT``). Every unit from the FFT output to the symbol
deinterleaver sustains one carrier per 32 clocks indefinitely. The symbol
period leaves room for this in the tightest case.

.. table:: Symbol budget at 8 MHz, guard 1/32

   ====  =================  =========  ===================  ==================  ========
   Mode  Symbol (clocks)    FFT        Pilot pre-pass       Carrier stream      Slack
   ====  =================  =========  ===================  ==================  ========
   8K    304,128            30,000     1,500 (6,100)        218,144             54,000
   2K    76,032             8,000      500 (1,600)          54,560              12,900
   ====  =================  =========  ===================  ==================  ========

The pre-pass figures in brackets apply while the integer search widens the
pre-pass to ±8 neighbours. Every arithmetic stage holds at most one 16x16
multiply or one 32-bit add between registers.

3. Symbol descriptor
====================

The window generator stamps a descriptor (``desc_t``) on every FFT window.
It travels beside every beat of the symbol and is constant within the symbol.
A unit may register it on the first beat.

.. table:: Descriptor fields

   ==================  ======  ===============================================================
   Field               Bits    Meaning
   ==================  ======  ===============================================================
   mode                1       2K or 8K
   guard               2       1/32, 1/16, 1/8, 1/4
   constellation       2       QPSK, 16-QAM, 64-QAM
   rate                3       1/2, 2/3, 3/4, 5/6, 7/8
   sym_idx             7       Symbol index, modulo 68 with frame_sync, else modulo 4
   frame_sync          1       sym_idx comes from frame sync
   pilot_phase_ok      1       sym_idx modulo 4 is the transmitter's
   seq                 8       Window sequence number, one more than the previous window
   seq_break           1       One or more symbols were lost before this one
   win_shift           13      Accumulated window shift W, modulo Nu
   est_valid           1       The channel estimate history is full
   gain_step           1       First symbol after a held in-band step or a tuner change
   gain_ratio          16      New over old gain, 2^-14 per LSB, with gain_step
   gain_inverse        16      Old over new gain, 2^-14 per LSB, with gain_step
   ==================  ======  ===============================================================

The window generator sets ``sym_idx`` to ``seq`` modulo 4 with
``pilot_phase_ok`` low. The channel estimator replaces ``sym_idx`` and sets
``pilot_phase_ok`` once the scattered-pilot phase is decided, and sets
``est_valid``. Once the TPS decoder holds frame sync, the equalizer replaces
``sym_idx`` on the equalized data cells with the index modulo 68 and sets
``frame_sync``. The TPS cells keep the estimator's index, so the
TPS decoder can compare its frame position with the scattered-pilot phase.
Because 68 is a multiple of 4, symbol parity is right from the pilot phase
alone.

The window generator sets the three gain fields from the front end. The channel
estimator scales the pilots of the symbols on either side of a step by
``gain_ratio`` or ``gain_inverse``, and the Doppler readout of the tracking
unit brings its pilot sums to one gain with ``gain_inverse``. A tuner word
change reaches the FFT input in the guard, so the symbol after it is decoded
like any other. A zero descriptor carries no step.

Any unit that discards a symbol sets ``seq_break`` on the next symbol it
passes on. A unit that receives a symbol whose ``seq`` is not one more than
the previous one also sets it. The first symbol after a flush carries
``seq_break``. The outer decoder restarts its sync search, packet counter and
Forney fill count on a break, because a gap in the symbol sequence shifts the
group phase of the packet stream.

4. Unit-boundary streams
========================

Streams between units are valid-qualified and carry no backpressure, except
the depunctured pair stream into the Viterbi decoder (valid and ready) and the
transport stream. The producer guarantees the minimum spacing in the table,
and the consumer accepts a beat at that spacing indefinitely. Each stream type
is a packed struct of ``cdm_pkg``.

.. table:: Streams

   ==========================  ===================  ===============  ==========================  ======================
   Stream                      Type                 Producer         Consumers                   Minimum spacing
   ==========================  ===================  ===============  ==========================  ======================
   Baseband samples            ``cplx_t``           ``cdm_fe``       ``cdm_acq``, ``cdm_trk``    32 clocks
   FFT window                  ``win_beat_t``       ``cdm_trk``      ``cdm_fft``                 32 clocks
   FFT bins                    ``bin_beat_t``       ``cdm_fft``      ``cdm_trk``, ``cdm_acq``    2 clocks (pre-pass),
                                                                                                 32 clocks (carriers)
   Rotated carriers            ``cell_beat_t``      ``cdm_trk``      ``cdm_chest``               32 clocks
   Estimated cells             ``est_beat_t``       ``cdm_chest``    ``cdm_eqm``                 32 clocks
   Equalized data cells        ``eq_beat_t``        ``cdm_eqm``      ``cdm_sdm``                 32 clocks
   TPS cells                   ``tps_beat_t``       ``cdm_eqm``      ``cdm_tps``                 32 clocks
   Depunctured pairs           ``pair_beat_t``      ``cdm_sdm``      ``cdm_vit``                 valid and ready
   Decoded bits                ``bit_beat_t``       ``cdm_vit``      ``cdm_outer``               4 clocks
   Impulse-response request    ``ir_req_beat_t``    ``cdm_chest``    ``cdm_fft``                 32 clocks
   Impulse response            ``ir_beat_t``        ``cdm_fft``      ``cdm_trk``, ``cdm_eqm``    2 clocks
   ==========================  ===================  ===============  ==========================  ======================

Each symbol stream carries ``first`` on its first beat and ``last`` on its
last. A descriptor port (``desc_t``) runs beside every symbol stream, the two
impulse-response streams included, where it is the descriptor of the symbol
whose pilots made the request.

Two values pass between units once per symbol or per profile rather than as
streams. Each is a packed struct that holds its value until the next update.

.. table:: Held values

   ===================  ===============  ===============  ===============  ================================================
   Value                Type             Producer         Consumer         Meaning
   ===================  ===============  ===============  ===============  ================================================
   Frame reference      ``frame_ref_t``  ``cdm_tps``      ``cdm_eqm``      The symbol with sequence number ``seq`` is
                                                                           symbol ``idx`` of its frame, valid with frame
                                                                           sync
   Channel extent       ``extent_t``     ``cdm_trk``      ``cdm_chest``    Middle and span of the measured profile in
                                                                           baseband samples, middle in the window frame,
                                                                           the W of that window, and a flag on the first
                                                                           extent after a move of the reading check
   ===================  ===============  ===============  ===============  ================================================

The frame reference always names a symbol that the equalizer has already
passed, so the equalizer finds the index of a later symbol with sequence
number s as (idx + (s − seq) modulo 256) modulo 68.

4.1 FFT bins
------------

The FFT emits two passes per symbol. The pilot pre-pass (``pass`` =
``PASS_PILOT``) emits the continual-pilot bins in ascending order of the
position list. While the integer search runs it emits, for each continual
pilot p, the bins p−8 to p+8, so ``carrier`` is signed. The carrier pass
(``PASS_CARRIER``) emits the K active carriers in ascending k. Carrier k sits
at FFT bin (k − (K−1)/2) modulo Nu, so the channel is centred on DC.

A unit-power data cell has RMS 4096 (``CELL_UNIT``) on each complex bin, 2^-3
of full scale. The same unit applies to the channel estimate (a flat unit
channel reads 4096) and to the equalized cell (a transmitted point of unit
power reads with RMS 4096).

4.2 Window ramp
---------------

The rotator of the tracking unit turns carrier k by −c_s plus
2π·(k − (K−1)/2)·W/Nu, and the pre-pass bins by the same ramp. The ramp uses
the signed index k − (K−1)/2, the true FFT bin, because a ramp over the
unsigned index would leave a common phase of 2π·852/2048 after a one-sample
window move, which the carrier loop would take as a frequency error.

4.3 Soft metrics
----------------

The axis value of the equalized cell is scaled to ASK units, r = z/4096
times √2, √10 or √42 for QPSK, 16-QAM and 64-QAM, so points fall on odd
integers. The metric follows the recursion of the reference chapter (section
3.3.2), D(M−1) = r and D(m) = 2^(m+1) − \|D(m+1)\|, with a positive D for bit
one. The output is round(4·D·csi/64) saturated to ±15. The bits of a cell
word take the axes and signs of the constellation mapping (interface
specification, section 5.3).

4.4 Bit permutation tables
--------------------------

For v bits per cell and blocks of 126 cells, table entry j = c·v + i (cell c
of the block, bit i of the cell word) holds n, the position within the block
of the coded bit that the transmitter placed there (0 to 126·v − 1, in the
order after puncturing). One table per constellation covers both the
demultiplexing and the bit interleaving.

4.5 Measurement rules
---------------------

Two rules hold for the measurement functions of the equalizer. Per-carrier MER divides each carrier's sum of
\|z − d\|² by the number of data cells that carrier held in the measurement,
not by the programmed number of symbols. A scattered-pilot carrier holds data
in three symbols of four, so dividing by the symbol count would read it
10·log10(4/3) = 1.25 dB too good. A carrier that held no data cell (a
continual pilot) is reported as not measured. The dB readouts pass through a
constant per-constellation correction, because decisions on noisy cells make
the raw figure read high at low MER.

4.6 Impulse-response path
-------------------------

The channel estimator writes the time-interpolated pilot-grid values of one
symbol (every third carrier, ascending) as a request on every second symbol,
during its carrier pass. Address a holds pilot-grid value a, and the FFT
clears the words past the last value. After the next symbol transform the FFT
runs an inverse transform of 1024 points (2K) or 4096 points (8K) on the
request and then, during the carrier pass of the symbol after that, in which
the estimator writes no request, emits the taps as the impulse-response stream
and writes zeros behind the read. Tap t of the profile lies at a delay of
t·Nu/(3·N) samples for a transform of N points. The rotated carriers are
turned back to W = 0, so in the frame of the window that produced the
request the tap lies at t·Nu/(3·N) + W samples, modulo Nu/3, where W is the
``win_shift`` of the stream's descriptor. A frame conversion with −W reads a
window move as a move of the channel, and the timing loop runs away. The stream leaves at the
fixed scale given in the FFT datasheet. The memory is never written while it
is transformed or read, and the transform never delays a symbol transform.

5. Unit ports
=============

Every datapath unit has ``i_clk``, ``i_rst_n`` and ``i_flush``. A flush is a
synchronous pulse of one or more clocks that returns every state of the unit
to its reset value but leaves register and table contents alone. Status
outputs use the ``*_status_t`` structs of ``cdm_pkg``. Register fields arrive
as individual ports named after the ``cfg_t`` field (``i_<field>``).

.. table:: Unit ports beyond clock, reset and flush

   ===============  =====================================================================================
   Module           Ports
   ===============  =====================================================================================
   ``cdm_fe``       i_adc_valid, i_adc_data, i_bandwidth, i_agc_target, i_agc_window_log2,
                    i_agc_gain_shift, i_agc_lock_band, i_agc_gain_init, i_agc_hold, i_dc_shift,
                    i_bb_target, i_nco_mode, i_nco_word, i_nco_update, i_sfo_word, i_sfo_update,
                    i_window_start, i_agc_restart, i_gain_hold, i_bb_band, i_bb_hyst, i_tuner_band,
                    o_agc_gain, o_agc_update, o_bb_valid, o_bb_data, o_status, o_gain_step,
                    o_gain_ratio, o_gain_inverse, o_tuner_step, o_bb_step
   ``cdm_acq``      i_bb_valid, i_bb_data, i_start, i_mode, i_guard, i_auto_mode, i_acq_edge_frac,
                    i_acq_confirm, i_acq_margin, i_acq_avg_log2, i_int_ratio, i_int_start, i_bin_valid,
                    i_bin, i_bin_desc, o_timing_valid, o_timing_count, o_timing_mode, o_timing_guard,
                    o_frac_word, o_int_valid, o_int_word, o_status
   ``cdm_trk``      i_bb_valid, i_bb_data, i_timing_valid, i_timing_count, i_timing_mode,
                    i_timing_guard, i_frac_word, i_int_valid, i_int_word, i_constellation, i_rate,
                    i_bin_valid, i_bin, i_bin_desc, i_ir_valid, i_ir, i_ir_desc, i_car_cfg, i_sam_cfg,
                    i_tim_cfg, i_tim_level, i_tim_max_step, i_gain_step, i_gain_ratio,
                    i_gain_inverse, i_tuner_step, o_win_valid, o_win, o_win_desc,
                    o_cell_valid, o_cell, o_cell_desc, o_nco_mode, o_nco_word, o_nco_update, o_sfo_word,
                    o_sfo_update, o_extent, o_status
   ``cdm_fft``      i_win_valid, i_win, i_win_desc, i_int_search, o_pos_req, i_pos_data, i_ir_req_valid,
                    i_ir_req, i_ir_req_desc, o_bin_valid, o_bin, o_bin_desc, o_ir_valid, o_ir, o_ir_desc,
                    o_status
   ``cdm_chest``    i_cell_valid, i_cell, i_cell_desc, i_pilot_seed, i_interp_set, i_interp_force,
                    i_interp_thr0, i_interp_thr1, i_interp_thr2, i_extent, i_cfg_req, o_cfg_rsp,
                    o_pos_cp_req, i_pos_cp_data, o_pos_tps_req, i_pos_tps_data, o_est_valid, o_est,
                    o_est_desc, o_ir_req_valid, o_ir_req, o_ir_req_desc, o_status
   ``cdm_eqm``      i_est_valid, i_est, i_est_desc, i_ir_valid, i_ir, i_ir_desc, i_frame_ref,
                    i_mer_avg_log2, i_mer_carrier_log2, i_mer_decision_corr, i_mer_corr_qpsk,
                    i_mer_corr_16qam, i_mer_corr_64qam, i_carrier_arm, i_capture_start, i_capture_kind,
                    i_capture_stride, i_capture_start_carrier, i_cfg_req, o_cfg_rsp, o_eq_valid, o_eq,
                    o_eq_desc, o_tps_valid, o_tps, o_tps_desc, o_status
   ``cdm_tps``      i_tps_valid, i_tps, i_tps_desc, i_tps_sync_word, i_tps_confirm, i_tps_miss,
                    i_tps_frame_num_pos, o_frame_ref, o_status
   ``cdm_sdm``      i_eq_valid, i_eq, i_eq_desc, i_cfg_req, o_cfg_rsp, o_pair_valid, i_pair_ready,
                    o_pair, o_status
   ``cdm_vit``      i_pair_valid, o_pair_ready, i_pair, i_ber_window_log2, o_bit_valid, o_bit, o_status
   ``cdm_outer``    i_bit_valid, i_bit, i_sync_confirm, i_sync_other, i_sync_hold, i_ed_seed,
                    o_ts_tvalid, i_ts_tready, o_ts_tdata, o_ts_tlast, o_ts_tuser, o_status
   ===============  =====================================================================================

The acquisition reports timing as ``o_timing_count``, the baseband sample
count since the last flush of the first sample of an FFT window. The tracking
unit counts the same baseband strobes from the same flush, so both counts
agree. The NCO word is in carrier spacings with 16 fraction bits
(``NCO_WORD_W`` = 24). The front end turns it into a phase increment of
word·2^16/Nu per baseband sample on a 32-bit accumulator, so the word means
the same for every bandwidth. The sampling word is a rate trim of 2^-24 per
LSB. Both words take effect on their update strobe.

The front end's flush leaves the tuner AGC's gain integrator and
``o_agc_gain`` alone. ``i_agc_restart`` returns them to ``i_agc_gain_init``
(within 4 clocks, with one ``o_agc_update`` if the word changes) and clears
the AGC lock. The control unit raises it together with the flush in every
flush clock of a restart through AGC, of a soft reset and of clearing
``CTRL.acq_enable``, and never without the flush. A retune and a mode change
in auto mode flush without it, so the AGC runs on from its present gain
(interface specification, section 8.3).

The loop settings reach the tracking unit as one ``loop_cfg_t`` per loop
(``i_car_cfg``, ``i_sam_cfg``, ``i_tim_cfg``), built from the ``*_GAIN`` and
``*_LOCK`` registers. ``i_carrier_arm`` and ``i_capture_start`` are one-clock
command pulses from ``MEAS_CMD``, and ``i_capture_start_carrier`` is
``CAPTURE_CFG.start``. The tracking, TPS and measurement units report
``trk_status_t``, ``tps_status_t`` and ``meas_status_t``. The per-carrier MER
and capture windows are banks of ``cdm_eqm`` on the configuration bus
(``TABLE_CARRIER_MER`` and ``TABLE_CAPTURE``), read only.

5.1 Top-level nets
------------------

In ``cdm_demod`` each unit is instantiated as ``u_<unit>`` (``u_fe``,
``u_acq``, ``u_fft``, ``u_trk``, ``u_chest``, ``u_eqm``, ``u_tps``, ``u_sdm``,
``u_vit``, ``u_outer``, ``u_ctrl``). The unit-boundary streams are carried by
the nets below, which invariant checkers may observe by hierarchical name.

.. table:: Unit-boundary nets in cdm_demod

   ===================================  ===================  ==============================
   Nets                                 Type                 Stream
   ===================================  ===================  ==============================
   bb_valid, bb_data                    ``cplx_t``           Baseband samples
   win_valid, win, win_desc             ``win_beat_t``       FFT window
   bin_valid, bin, bin_desc             ``bin_beat_t``       FFT bins
   rot_valid, rot, rot_desc             ``cell_beat_t``      Rotated carriers
   est_valid, est, est_desc             ``est_beat_t``       Estimated cells
   eq_valid, eq, eq_desc                ``eq_beat_t``        Equalized data cells
   tps_valid, tps, tps_desc             ``tps_beat_t``       TPS cells
   pair_valid, pair_ready, pair         ``pair_beat_t``      Depunctured pairs
   dec_valid, dec                       ``bit_beat_t``       Decoded bits
   ir_req_valid, ir_req, ir_req_desc    ``ir_req_beat_t``    Impulse-response request
   ir_valid, ir, ir_desc                ``ir_beat_t``        Impulse response
   frame_ref                            ``frame_ref_t``      Frame reference
   extent                               ``extent_t``         Channel extent
   datapath_flush                       logic                Flush of every datapath unit
   agc_restart                          logic                Return of the tuner AGC to its initial gain
   nco_word, nco_update                 logic signed         NCO word applied by the front end
   sfo_word, sfo_update                 logic signed         Sampling word applied by the front end
   ===================================  ===================  ==============================

6. Configuration bus and tables
===============================

The control unit holds the continual-pilot and TPS position lists in flops
and serves them through read ports (``pos_rd_req_t`` in, position out one
clock later). The other tables sit in banks inside the units that read them:
H(q) and the bit permutations in ``cdm_sdm``, the interpolator coefficients in
``cdm_chest``. The control unit reaches them over the configuration bus
(``cfg_req_t`` and ``cfg_rsp_t``). A request is held until the bank answers
ready for one clock, which it does within 16 clocks (``BANK_WAIT_MAX``). Read
data is valid with ready. A bank serves the request in a cycle that its own
datapath leaves free.

7. Memories
===========

.. table:: Main memories

   ============================  ===========================  ==============
   Memory                        Size                         Unit
   ============================  ===========================  ==============
   Correlator delay line         8192 x 2 x 8 bits            ``cdm_acq``
   FFT symbol buffers            2 x 4 banks x 2048 x 32      ``cdm_fft``
   Impulse-response memory       4096 x 32                    ``cdm_fft``
   Per-carrier MER               6817 x 32                    ``cdm_eqm``
   Capture buffer                4096 x 32                    ``cdm_eqm``
   Channel estimator data delay  3 symbols of cells           ``cdm_chest``
   Pilot history                 2 x 2273 x 32                ``cdm_chest``
   Symbol deinterleaver          6048 x (32 + 8)              ``cdm_sdm``
   H(q) tables                   (1512 + 6048) x 13           ``cdm_sdm``
   Survivor memory               512 steps x 64 decisions     ``cdm_vit``
   Forney deinterleaver          1122 x 8                     ``cdm_outer``
   RS codeword buffers           3 x 204 x 8                  ``cdm_outer``
   Packet FIFO                   16 x 188 x 10                ``cdm_outer``
   ============================  ===========================  ==============

Arrays above 4,096 bits map to the PDK's memory macros in the layout flow.
Smaller arrays stay as flops.

8. Numeric budget
=================

The 45 dB implementation MER target leaves about 3 dB over the sum of the
contributors below. Each figure is in dB below the power of a unit data cell.

.. table:: Noise budget

   ==============================================  ========
   Contributor                                     Budget
   ==============================================  ========
   ADC quantization in band                        −62 dB
   Mix, half-band, Farrow and channel filter       −60 dB
   NCO                                             −75 dB
   FFT against a floating-point transform          −60 dB
   Storage quantization in the channel estimator   −60 dB
   Frequency interpolation inside the extent       −50 dB
   Equalizer arithmetic                            −60 dB
   ==============================================  ========
