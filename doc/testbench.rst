==================================
Chertsey-DEMOD Top-Level Testbench
==================================

1. Design
=========

The top-level testbench drives ``cdm_demod`` from its ports alone, as a
tuner, an ADC, firmware and a transport-stream sink would. An OFDM
transmitter written from the reference chapter (OFDM for Digital Broadcasting
Applications, sections 3.2 and 3.4.1) and the loaded table sets produces
baseband symbols. A channel, an IF converter, a tuner and a 12-bit ADC turn
them into the sample stream on ``i_adc_data``. A firmware model loads the
tables and registers over APB, and a sink with random backpressure takes the
packets and hands them to a scoreboard. Monitors watch the unit-boundary nets
of section 5.1 of the architecture description.

Every ADC sample driven into the block is also written to a capture file that
the reference receiver in ``dv/model`` reads, so the model and the block see
the same seeds. The testbench is written in plain classes and runs in the
simulator and in Verilator.

The parts are listed below.

.. table:: Testbench parts

   ========================  ==========================  ====================================================
   File                      Part                        Function
   ========================  ==========================  ====================================================
   cdm_tx_pkg.sv             ``cdm_ofdm_tx``             Packets, outer and inner coding, mapping, pilots, TPS,
                                                         inverse FFT and guard interval
   cdm_tx_pkg.sv             ``cdm_tables``              Table sets from ``dv/tests/cases`` and their rule
                                                         checks
   cdm_tx_pkg.sv             ``cdm_tps_layout``          TPS fields and parity generator from
                                                         ``tps_layout.txt``
   cdm_chan_pkg.sv           ``cdm_channel``             Stages on complex baseband: static echoes, carrier
                                                         offset, drift, Rayleigh paths, phase noise, fade,
                                                         AWGN, with echoes and Rayleigh paths switched on and
                                                         off at a symbol
   cdm_chan_pkg.sv           ``cdm_if_converter``        Resampling to the ADC rate and mixing to a quarter of
                                                         it, with an optional sampling offset and the tuner's
                                                         own oscillator
   cdm_chan_pkg.sv           ``cdm_adc``                 Tuner gain from ``o_agc_gain``, DC offset, rounding
                                                         and clipping to 12 bits
   cdm_chan_pkg.sv           ``cdm_adc_source``          The chain above and the capture files
   cdm_fw_pkg.sv             ``cdm_apb_driver``          APB4 reads and writes with PSTRB, PSLVERR and wait
                                                         checks
   cdm_fw_pkg.sv             ``cdm_firmware``            Table loading, register programming, lock polling
   cdm_fw_pkg.sv             ``cdm_tps_reader``          TPS frames read over APB, parity check, comparison
                                                         with the frames sent
   cdm_ts_pkg.sv             ``cdm_ts_sink``             AXI4-Stream sink with backpressure and protocol checks
   cdm_ts_pkg.sv             ``cdm_scoreboard``          Packet order and content against the transmitter
   cdm_mon_pkg.sv            ``cdm_soft_checker``        Soft metrics against the recursion on the equalized
                                                         cell
   cdm_mon_pkg.sv            ``cdm_mer_monitor``         MER of each equalized symbol against the transmitted
                                                         cells
   cdm_mon_pkg.sv            ``cdm_capture_monitor``     The last eight symbols of each capture kind at the
                                                         unit boundary
   cdm_feature_pkg.sv        ``cdm_mer_check``           MER_AVERAGE and its symbols at C/N steps for the
                                                         model, lock loss and return helpers
   cdm_feature_pkg.sv        ``cdm_lock_periods``        Packets delivered in each period of o_lock high
   cdm_feature_pkg.sv        ``cdm_channel_test``        Parametrized tracking and acquisition test
   cdm_feature_pkg.sv        ``cdm_sensitivity_test``    Post-Viterbi BER at C/N steps from the decoded-bit
                                                         checker (section 4.4)
   sensitivity_check.py      ``check``                   The reference receiver's errors on the same symbols
                                                         and the two BER crossings
   cdm_true_mer_test.svh     ``cdm_true_mer_test``       MER_AVERAGE, NOISE_VAR and the per-carrier window at
                                                         C/N steps for the true-MER check (in ``dv/top``)
   true_mer_check.py         ``check``                   The readouts against the true MER of the capture
                                                         (section 4.5)
   fading_check.py           ``check``                   Lock periods of a Rayleigh test against the model's
                                                         decode at the block's windows (section 4.9)
   fading_trace.py           ``trace``                   Each unit boundary of a recorded run against the
                                                         model, symbol by symbol (section 4.9)

   cdm_switch_test.svh       ``cdm_window_locator``      Each FFT window placed in the channel's output by its
                                                         content, and its paths against the guard span (in
                                                         ``dv/top``)
   cdm_switch_test.svh       ``cdm_switch_test``         Path switch, removed symbol and flat fade while locked
                                                         (in ``dv/top``)
   cdm_env_pkg.sv            ``cdm_top_env``             Start-up, resets, progress and verdict
   cdm_tb_bench.sv           ``cdm_tb_bench``            DUT instance ``dut``, port assertions, watchdog
   cdm_tb_boundary_mon.sv    ``cdm_tb_boundary_mon``     Checkers on the unit-boundary nets
   cdm_tb_meas_mon.sv        ``cdm_tb_meas_mon``         Feeds the estimated, equalized and impulse-response
                                                         streams to the MER and capture monitors, and writes
                                                         the decoded bits out when a test asks
   cdm_lock_pkg.sv           ``cdm_lock_invariant``      The lock invariant of section 8.6 of the interface
                                                         specification against the channel's true offsets
   cdm_tb_lock_mon.sv        ``cdm_tb_lock_mon``         Feeds the lock invariant checker every clock
   ========================  ==========================  ====================================================

2. Stimulus
===========

2.1 Transmitter
---------------

The transmitter follows the conventions of section 4 of the architecture
description, which the reference model shares. Packet n carries 0x47, then n
as a 32-bit big-endian number in bytes 1 to 4, then 183 bytes of an
X^31 + X^28 + 1 sequence that runs across packets, taken MSB first and seeded
with the payload seed. Packet 0 opens an energy-dispersal group. The first
2244 bytes out of the Forney interleaver, which hold its zero fill, are never
sent, so transmission starts with byte 2244 of the interleaved stream and
symbol 0 of a frame.

The TPS bits follow the team's own layout in ``dv/tests/cases/tps_layout.txt``,
which ``gen_tps_layout.py`` writes and which the reference model reads too.
It is not the standard's layout. The fields are listed below, with codes as in
``TX_CFG``.

.. table:: TPS layout

   ==============  ==========  ==========================================================
   Field           Bits        Content
   ==============  ==========  ==========================================================
   sync            s1 to s16   ``TPS_SYNC`` on even frame numbers, its inverse on odd ones
   mode            s17         0 2K, 1 8K
   guard           s18, s19    Guard code
   constellation   s20, s21    Constellation code
   rate            s22 to s24  Code rate code
   length          s25 to s30  32
   frame_number    s31, s32    Frame number modulo 4, so ``TPS_CFG.frame_num_pos`` is 31
   cell_id         s33 to s48  0x5A3C
   parity          s54 to s67  Remainder of s1 to s53 by the generator 0x547D
   ==============  ==========  ==========================================================

The generator is the product of the minimal polynomials of α and α^3 for the
primitive polynomial x^7 + x + 1, a shortened two-error-correcting BCH code.
The frame number of transmitted frame f is f plus ``tps_first_frame``, which a
test sets so that a superframe boundary falls early in the run.

Baseband samples have unit power per cell on each FFT bin. Carrier k sits at
bin (k − (K − 1)/2) modulo Nu.

2.2 Channel, tuner and ADC
--------------------------

The channel runs its stages in the order they are added. Each stage reports
how it changes the mean power, and the ADC level is set from that figure
before the first sample. The stages and settings are listed below.

.. table:: Channel and ADC settings

   =====================  ===============================================================
   Setting                Meaning
   =====================  ===============================================================
   Echo                   Delay in baseband samples, amplitude and phase, beside a unit
                          main path
   Fractional echo        Delay in fractions of a baseband sample (at least 32), amplitude
                          and phase in radians, beside a unit main path, read through the
                          IF converter's windowed sinc
   Carrier offset         Offset in carrier spacings
   Drift                  Carrier offset at the start and its change per symbol, start
                          phase from its own seed
   Rayleigh path          Delay, mean power and maximum Doppler frequency of each path, a
                          sum of M sinusoids from the stage's own seed (section 2.4), no
                          fixed main path
   Held path              A Rayleigh path that stops fading at a transmitted symbol and
                          keeps a given gain from then on
   Switched path          An echo or Rayleigh path present only from one baseband sample
                          to another, set from a transmitted symbol number, so that a path
                          can appear or vanish while the block is locked
   Phase noise            Wiener phase of a given linewidth in Hz, own seed (section 2.4)
   Echo main gain         The gain of the main path of the static echo stage, 0 for a
                          channel of echoes alone
   Start phase            Baseband samples of the transmission skipped before the first
                          one sent
   Start time             Baseband time of the first ADC instant after the first channel
                          output, which may hold a fraction of a sample (``lead_time``)
   Fade                   Signal set to 0, or scaled by a flat fade depth, over whole
                          symbols, stages after it still run
   Removed symbol         The samples of one whole transmitted symbol thrown away
                          before the first stage
   Output record          The last samples of the channel's output, kept for the window
                          locator
   AWGN                   C/N in dB against the mean cell power on each FFT bin, can be
                          changed in mid-run with the noise sequence kept
   Sampling offset        ADC clock error in ppm, applied in the IF converter
   Tuner oscillator       The IF held at a quarter of the nominal ADC rate by the tuner's
                          own oscillator, so that the sampling offset also offsets the
                          carrier (below)
   ADC RMS                400 codes at gain word 0x800 (the reference model's level)
   Tuner gain             (o_agc_gain − 0x800) / 16 dB, applied to the IF
   Level step             A change of the received level in 1/16 dB, added to the tuner
                          gain at one ADC sample (``level_step`` of the ADC driver)
   DC offset              Codes added before rounding
   =====================  ===============================================================

Each stage declares through ``carrier_shift()`` the carrier offset that it
puts on the signal at the present sample, which the lock invariant checker
reads (section 4.1). A stage that a test defines for itself must override it,
because the base class declares nothing.

The IF converter evaluates a Kaiser-windowed sinc (β = 9, 64 taps, cut-off at
half the baseband rate) at each ADC instant, so one path serves the four
bandwidths and a sampling offset. The filter is centred on the output
instant, which keeps the capture on the baseband timeline of the reference
model. The real IF is Re{u(n)·j^n}.

The interface specification gives ``o_agc_gain`` as dB-linear but no scale.
The tuner model takes 1/16 dB per LSB, the unit of the AGC target.

Without the tuner oscillator the IF follows the ADC clock, which leaves the
carrier where it was sent whatever the sampling offset, as in the tests
``top_8k_ppm_p100`` and ``top_8k_ppm_m100``. With it the IF stays at
f_IF = 64/7 MHz, and an ADC clock s ppm slow sees the carrier
s·10^-6·f_IF higher. The IF converter then takes Re{u(n)·j^n·e^(jπns·10^-6/2)}.
In carrier spacings of the nominal baseband rate the offset is
s·10^-6·Nu·f_IF/fb, where fb is the baseband rate, which gives 0.82 spacings
in 8K at 100 ppm and 8 MHz. The channel adds it to the offset that its stages
declare, so the lock invariant checker takes it into ε (section 4.1).

2.3 Capture files
-----------------

Each run leaves the files below in its output folder.

.. table:: Output files

   ==============  ===============================================================
   File            Content
   ==============  ===============================================================
   adc.bin         Every ADC sample driven, int16 little-endian
   adc.json        Sidecar read by the reference receiver: mode, guard, bandwidth,
                   constellation, rate, tables folder, seeds, channel settings
   packets.hex     Every packet the transmitter coded, 376 hex digits a line
   ==============  ===============================================================

2.4 Fading and phase noise models
---------------------------------

Each Rayleigh path has the gain

   g(n) = √(P/M) · Σ_m [cos(ω_m·n + a_m) + j·sin(ω_m·n + b_m)],  m = 1 … M

with M = 16 unless a test sets another count, ω_m = 2π·fd·cos(α_m)/fs and α_m = (2πm − π + θ)/(4M), where fd
is the path's maximum Doppler frequency, fs the baseband rate and P its mean
power. The stage draws θ uniform in [0, π/2) when the path is added, and then
a_1 to a_M and b_1 to b_M uniform in [0, 2π), all from its own generator in
that order. The frequencies lie on a quarter of the circle of arrival angles,
and each oscillator contributes at +ω_m and −ω_m, so that the spectrum over
realizations approximates the classical (Jakes) spectrum and the
autocorrelation follows J0(2π·fd·τ).

The phase noise stage adds a Wiener phase whose increment per baseband sample
is Gaussian with variance 2π·Δf/fs. Its spectrum is Lorentzian with a full
width Δf at half maximum, and far from the carrier its level is
Δf/(2π·f²), −85 dBc/Hz at 10 kHz for Δf = 2 Hz.

The test ``tb_channel`` checks the models against these laws, with the DUT
held in reset. The checks and their tolerances are listed below.

.. table:: Channel model checks

   ==================  ===================================================================  ===============
   Model               Check                                                                Tolerance
   ==================  ===================================================================  ===============
   Rayleigh path       Autocorrelation averaged over 128 seeds and 256 start samples drawn  0.05 at every
                       over 1000/fd, at 31 lags from 0 to 3/fd, against J0(2π·fd·τ)         lag, real and
                       computed by a 256-point midpoint rule. The imaginary part against 0  imaginary part
   Wiener phase        Variance of the phase change over 10 samples at 10 Hz linewidth      ±5 %, and below
                       and 1 kHz sampling, from 200,000 samples, against 2π·Δf·τ. Mean      3·10^-3 rad
                       phase step against 0
   Switched paths      An echo of 0.5 on from sample 100 to 200 and a Rayleigh path on      Exact
                       from 50 to 150, on a constant input
   Tuner oscillator    8K, 100 ppm, a constant baseband signal. The rotation of the IF      10^-3 spacings
                       mixed down by e^(−jπn/2) against the declared offset of 0.8192
                       spacings, and 0 with the IF locked to the ADC clock
   ==================  ===================================================================  ===============

3. Firmware
===========

After ``i_rst_n`` the firmware reads ``ID``, loads the position lists of both
modes, the bit permutation of the programmed constellation, H(q) of the
programmed mode and the interpolator sets, and reads every entry back. It then
writes ``TX_CFG`` one byte lane at a time, writes ``CHEST_CFG``, ``ED_SEED``
and ``TPS_SYNC``, then the writes that the test adds (``TPS_CFG``,
``MER_CFG``, timeouts), and sets ``CTRL.acq_enable``. Illegal values
(constellation 3, energy-dispersal seed 0), the unassigned offsets 0x024 and
0x02C, a write to either read-only window and a read past the capture buffer
must answer PSLVERR and leave the registers unchanged. The MER tests also write the
correction values that the equalizer datasheet recommends (0 for QPSK and
16-QAM, −48 for 64-QAM). Two options change the set-up.
With ``tps_driven`` the firmware writes QPSK 1/2, loads all three bit
permutations and later takes the constellation and rate from the first TPS
frame with good parity. With ``auto_mode`` it sets ``TX_CFG.auto_mode``,
writes the wrong mode and guard beside it and loads both H(q) tables.

A test on a fading channel can have the firmware follow the Doppler class,
as the interface specification (section 8.7) asks of a receiver. The
firmware then reads ``DOPPLER`` every four symbols from the end of its
set-up. It starts in the fixed class, and each valid reading with a new
value that lies outside the keep range of the present class selects the
class whose enter range holds it. It then writes that class's ``CAR_GAIN``,
``CAR_DET`` and ``CAR_LOCK`` words in that order. The class table sits in
one place in ``cdm_firmware``. A test that runs under one class throughout
writes the same three words with the register set-up instead.

The TPS reader runs beside the other firmware threads, which share the APB
driver through a semaphore. Twice a symbol it reads ``TPS_FRAMES``. When the
count moves it reads ``TPS_STATUS`` and ``TPS_BITS0`` to ``TPS_BITS2`` (again
if the count moved during the reads), divides s1 to s67 by the generator,
finds the whole frame sent last with the same frame number, and compares all
67 bits. It also checks ``IRQ_RAW.tps_frame`` and clears it, ``frame_sync``
and ``superframe_sync``, and records when ``CHEST_STATUS.est_valid`` and
``TPS_STATUS.frame_sync`` were first seen. After a
hard reset only the position lists and registers are loaded again, and the
bank tables are expected to hold their contents.

4. Checks
=========

Every check below counts into the verdict, and ``TEST PASSED`` is printed only
when all counts are zero.

.. table:: Checks

   ==============================  ====================================================================
   Checker                         Rule
   ==============================  ====================================================================
   Scoreboard                      Every unflagged packet equals the transmitted packet with its
                                   sequence number and follows the previous packet directly. A flagged
                                   packet may be wrong and takes the next number. A gap is accepted
                                   only across a reset or flush, and never a repeat. After a change of
                                   multiplex it moves to the new transmitter at the first unflagged
                                   packet equal to one of the new transmitter's packets, because the
                                   outer decoder may deliver before the lock state reaches SYNC.
   Sink                            tuser[0] on the first byte only, tlast on byte 188 only, tuser[1]
                                   constant in a packet, 0x47 first, the transport error indicator on
                                   flagged packets, tvalid and the beat held while tready is low
   APB driver                      PSLVERR as expected, PRDATA 0 on an error, PREADY within 80 cycles
   Port assertions                 PREADY and tvalid low in reset, outputs known after reset, PRDATA
                                   and PSLVERR 0 outside the completing cycle, o_agc_gain changes only
                                   with o_agc_update, o_lock equal to LOCK_STATE.lock
   Stream monitors                 Minimum spacing, first and last framing, beats per symbol (K
                                   carriers, 1512 or 6048 data cells, 17 or 68 TPS cells), descriptor
                                   constant in a symbol, seq one more than the last or seq_break
   Cell tags                       The estimator's cell type of every carrier against the loaded
                                   position lists and the scattered-pilot rule
   Soft metrics                    Every depunctured pair within one LSB of the recursion of section
                                   4.3 of the architecture description, applied to the equalized cells
                                   of the same symbol, after symbol and bit deinterleaving
   Decoded bits                    Reported, never failed. The Viterbi output is aligned to the
                                   transmitted information bits and its bit errors are counted, to
                                   tell a decoder fault from an outer-decoder fault
   Lock interrupt                  After each lock IRQ_STATUS.lock_gained is set and o_irq is high,
                                   and o_irq is low in the cycle after IRQ_STATUS is cleared
   Status registers                SDM_ERASED and DROP_COUNT 0, UNCORRECTABLE 0 on clean channels
   TPS frames                      Parity of every latched frame, all 67 bits equal to the frame sent
                                   with its number, frames consecutive, frame number field equal to
                                   ``TPS_STATUS.frame_number``, tps_frame raised
   Equalizer MER                   Each equalized symbol with est_valid is matched to the transmitted
                                   symbol of its pilot phase with the least error among the last 24
                                   sent, and its MER is Σ w\|d\|² / Σ w\|z/4096 − d\|² with w = CSI²,
                                   which follows \|H\|² as in the reference model. The unweighted
                                   figure is reported too. Tests compare it with a floor or with
                                   ``MER_AVERAGE`` over the same number of symbols
   Packet drops                    Where a test lets the FIFO overflow, the packets missing from the
                                   stream equal DROP_COUNT, at least 16 packets leave the FIFO after
                                   each stall before the first gap, and fifo_drop is raised
   Lock invariant                  While o_lock is high, no residual offset that ``LOCK_CFG.loop_wait``
                                   covers has been above its threshold for longer than the interface
                                   specification allows (section 4.1)
   Hold after lock                 After every rise of o_lock the test runs on for N + 4 symbol
                                   periods, and o_lock must stay high and the stream keep the packet
                                   rate unless the test declared a cause (section 4.8)
   Watchdog                        A run that passes its cycle limit ends with ``$fatal``
   ==============================  ====================================================================

A continual pilot on the scattered-pilot grid may be tagged as either pilot
type. The soft-metric checker aligns the pair stream to the equalized symbols
on the first 64 pairs after each restart, so symbols that the demapper never
passes on (before its first full symbol) are skipped and counted, not failed.
It aligns only on a symbol whose cells are not all zero, because the symbols
before a valid estimate give one and the same pattern, and it expects a whole
erased readout when the next symbol repeats the parity or changes the mode,
as the demapper's readout rules give.

When a test stops early it reports the beats and symbols seen on each
boundary stream, the first silent one, and the status registers.

4.1 Lock invariant
------------------

The lock invariant checker runs in every top-level test. Module ``u_lock`` of
``tb`` samples ``o_lock``, ``i_rst_n``, the nets ``nco_word`` and ``sfo_word``
of ``cdm_demod`` and the APB bus at every rising clock edge, and hands them to
the one ``cdm_lock_invariant`` object of ``cdm_lock_pkg``. The environment
attaches the ADC source of its test when it builds it and again when a test
changes the multiplex, and its verdict adds the checker's failures. The
checker takes its inputs as listed below.

.. table:: Inputs of the lock invariant checker

   ==================  =========================================================================
   Input               Source
   ==================  =========================================================================
   ε                   Sum of the carrier offsets that the channel stages declare at the present
                       sample, the drift ramp included, and the tuner oscillator's offset
                       (section 2.2)
   p                   1/(1 + s·10^-6) − 1 in ppm, where s is the IF converter's sampling offset
   w_nco, w_sfo        ``nco_word`` (2^-16 spacing) and ``sfo_word`` (2^-24) of ``cdm_demod``
   thr                 ``CAR_LOCK.threshold`` and ``SAM_LOCK.threshold``, from the completed APB
                       writes without PSLVERR, with their byte strobes, and the reset values
                       after ``i_rst_n``
   a, m                ``acc_log2`` and ``window_log2`` of ``CAR_DET`` and ``SAM_DET``, taken the
                       same way
   Covered loops       ``LOCK_CFG.loop_wait`` bits 0 and 1, taken the same way
   Nu, Ng, bandwidth   The transmitted mode, guard and channel bandwidth of the attached source
   ==================  =========================================================================

The testbench's sampling offset s moves the ADC instants through the baseband
by (1 + s·10^-6) per sample, so a positive s is an ADC clock that runs slow
and p is negative. The residuals are ε + w_nco·2^-16 spacings and
p + w_sfo·2^-24·10^6 ppm, and the thresholds are those of the interface
specification, section 8.6. The symbol period is (Nu + Ng)·288/B clock cycles
for a channel of B MHz. Each residual keeps the cycle at which it last rose
above its threshold, whether or not ``o_lock`` is high and whether or not its
loop is covered. A violation is counted when ``o_lock`` is high, the loop is
covered and that run has lasted more than N = n(m) + 2^a + 1 symbol periods,
the count of section 8.6 of the interface specification for the loop's own a
and m. It is counted once per run. Where a write of ``LOCK_CFG.loop_wait``
brings the loop under the invariant after the run began, the periods count
from that write, and so they do from a write of ``*_LOCK`` or ``*_DET`` that
changes the loop's threshold, a or m. A write of the value already held
changes nothing. A write that lowers a threshold below the residual starts
the run itself. The settings are never read back from the block, so a write
that the block refuses with PSLVERR leaves the checker's settings as they
were.

Rayleigh paths and phase noise declare no offset. Their Doppler spread is
centred on the carrier and a Wiener phase has no mean frequency, so the
carrier loop's following of them counts as residual. A stage that declares
no offset of its own (the base class answers so) leaves the invariant
undecided, and so do a missing source, a source that has not started and an
unknown word. Each stretch of cycles with ``o_lock`` high in which the checker
cannot decide counts as one failure.

At the end of a test the checker prints the largest carrier and sampling
residual seen while ``o_lock`` was high, with the threshold in force at that
moment, the symbol of the first rise of ``o_lock``, the symbols with
``o_lock`` high, its violation and undecided counts and the period count N of
each loop in force at the end, on a ``METRIC`` line. The test
``tb_lock_invariant`` shows that it can fail (section 5). The test
``tb_lock_invariant_det`` runs the same bench with programmed settings. While
a wrong channel runs it writes ``CAR_DET`` 0x105 (N = 38), ``SAM_DET`` 0x204
(N = 23), both back to their reset values, and ``CAR_DET`` again with the
value it holds. It passes when the checker finds no violation after one
period less than the new N from each write, one after two periods more, and
no restart of the count on the repeated write.

4.2 Statistics windows
----------------------

The statistics test writes the block's equalized cells (value and CSI of each
data cell of every matched symbol), the depunctured pairs that the decoder
takes and the decoded bits to files, and ``check.py`` rebuilds each window as
the interface description and the decoder datasheet define it. A compared
bit is each pair value that is not erased, X before Y, and it is an error
where the soft value read as a bit (above zero is one) differs from the
decoded bits re-encoded. The decoded bits are placed on the pairs by the
model's own decoding of the same pairs. The model also demaps the equalized
cells with the demapper's rounding, deinterleaves and depunctures them and
counts the errors of those pairs over the same windows. The demapper
datasheet lets a soft value differ from the exact rounding where the exact
value lies within 0.02 LSB of a half, so that count may differ from the
readout by the number of compared values of the window within 0.02 of +0.5.
The expected counts are listed below.

.. table:: Expected statistics counts

   ==================  =================================================  ===============================
   Register            Expected                                           Freedom
   ==================  =================================================  ===============================
   STAT_BER_BITS       16 symbols of coded bits (96,768 in 2K 16-QAM)     ±64 steps of compared bits
   STAT_BER_ERRORS     Errors of the pairs over the window's compared     Start of the first window
                       bits, and the model's errors from the cells        and, for the model, values
                                                                          within 0.02 of +0.5
   STAT_RS_BYTES,      reedsolo on the decoded bits through the model's   Start of the first window
   STAT_RS_BITS,       outer decoder, summed over STAT_PACKETS codewords
   STAT_UNCORRECTABLE
   STAT_PACKETS        16 symbols of codewords (29.6 in 2K 16-QAM 1/2)    Less than 2
   STAT_DROPS          No more than the packets missing from the stream   None
   ==================  =================================================  ===============================

The windows are consecutive, so a single start position in the model's
compared bits must give every window's error count, and a single start
codeword every window's RS counts. The start is free because the
specification ties a window end to an FFT window start and not to a bit
position, which depends on the pipeline's latency. The ±64 steps cover the
decoder, whose bits leave in traces of 64 steps, so the bits compared between
two window ends vary by up to one trace. The packet count may differ by one
from the codeword rate at each end of the window. Each window is read twice
and the seven counts must not change between the reads, so they come from one
window end, and a window must be read within one symbol of 16 symbols after
the one before, so that none is missed.

4.3 MER readout
---------------

A MER test records, for each C/N step, the ``MER_AVERAGE`` readout and the
transmitted symbol numbers of the average it holds, which are those of the
last 2^n symbols that the equalizer monitor has matched when the new readout
is seen. ``check.py`` runs the reference receiver on the ADC capture of the
same run and takes its MER against the transmitted cells over the same
symbols, as Σ\|H\|²\|d\|² / Σ\|H\|²\|z − d\|², the weighting of the block's own
figure, plus the estimate noise correction C_s that the model computes for
its own set (section 4.5). The readout must be within 0.3 dB of it at every
step. The equalizer
monitor's figure over the same symbols is printed beside it and is not
checked, because the requirement compares the readout with the model.

4.4 Post-Viterbi BER
--------------------

The sensitivity test counts the block's post-Viterbi errors with the
decoded-bit checker of section 4, which watches ``dec_valid`` and ``dec``
between the Viterbi and outer decoders. The checker aligns the decoded bits
to the transmitter's information bits once after lock and keeps, for each
alignment, the span of information bits it checked and the position of every
wrong bit. Information bit i belongs to transmitted symbol i / b, where b is
the number of information bits a symbol carries (6,048 in 2K 64-QAM 2/3),
because the inner interleavers work within one symbol.

A point of ``cdm_sensitivity_test`` sets the C/N of the AWGN stage at the
next baseband sample that the channel produces. The first whole transmitted
symbol after that sample opens the point, and the symbols counted are given
by their numbers in the transmitter. After the last point the test waits
until the checker has passed the last counted bit, then writes one line per
point to ``sensitivity.txt`` in the output folder: the C/N, the first and
last symbol, the bits checked, the bit errors and the equalizer monitor's
MER over the same symbols. A point fails when fewer bits were checked than
its symbols hold or when a symbol was not matched by the equalizer monitor,
and the test fails when lock is lost during the points.
``sensitivity_check.py`` reads the file, decodes the capture with the
reference receiver, counts the model's errors on the same symbols and
compares the crossings (verification plan, section 4.3).

4.5 True MER
------------

The MER tests of section 4.3 compare the readout with a model that carries
the same channel estimator, so a loss that both share does not show. The
true-MER tests compare the readouts with the MER of the received signal
itself. ``cdm_true_mer_test`` records, at each C/N step, ``MER_AVERAGE`` and
its symbols as in section 4.3, ``NOISE_VAR`` read at once after it (both are
updated together), and the mean \|H\|^2 of the estimated symbols that the
boundary monitor keeps, in units of a unit channel. For a per-carrier step it
writes ``MEAS_CMD.carrier_arm`` in the cycle after the equalizer monitor has
measured a symbol, in the gap before the next symbol reaches the equalizer,
so the window holds the next 2^n symbols that the monitor matches. The test
fails when a symbol starts at the equalizer during the write, when a symbol
of the window is not matched or when the window's symbols are not
consecutive. It then reads every word of ``TABLE_CARRIER_MER``. Each step is
written to ``true_mer_points.txt`` with the transmitted symbols it covers.

``true_mer_check.py`` runs the reference receiver on the capture and forms
the figures below on the same symbols. The true channel H is the response of
the sidecar's echoes beside a unit main path, with one complex gain and one
delay fitted to every cell of each symbol, which place it at the model's
level and window. The fit takes three parameters from 1,705 or 6,817 cells,
about 0.1 % of the noise, and no channel estimate enters the true figures.
The sidecar does not record a main-path gain, switched paths or Rayleigh
paths, so the true figures hold only for static echoes beside a unit main
path. Every checked figure must lie within 0.3 dB of the true one.

.. table:: Figures of the true-MER check

   ========================  ======================================================================
   Figure                    Definition on the data cells of the readout's symbols
   ========================  ======================================================================
   True MER                  Σ\|H·X\|^2 / Σ\|Y − H·X\|^2, with Y the model's received cell and X
                             the transmitted one, the weighting of the block's own figure
   True per-carrier MER      n_k / Σ\|Y/H − X\|^2 over the n_k data cells of carrier k, the
                             definition of the equalizer datasheet (section 6.5)
   True noise                Mean \|Y − H·X\|^2 over the mean \|H\|^2 of all carriers
   Noise readout             ``NOISE_VAR`` / (2^24 · mean \|H\|^2 of the block's estimates)
   Per-carrier readout       Bits 15:0 of each measured word, and bit 31 against the carriers
                             that hold data cells
   Model readout             The model's MER against the transmitted cells through its own
                             estimate (section 4.3) plus C_s, the estimate noise correction of
                             the equalizer datasheet (section 6.8) that the model computes from
                             the coefficients of its own set. Reported, not checked
   ========================  ======================================================================

The per-carrier limit applies to the mean difference over all measured
carriers, over the scattered-pilot carriers and over the others, and the
check also compares the comb (the mean over the scattered-pilot carriers less
the mean over the others) with the same difference of the true figures. The
spread of single carriers is reported beside that of the model's corrected
readout (verification plan, section 4.5). The model's packets must all be
correct, as in the other checks.

At every point of 40 dB C/N or more the check also prints a ``block_floor``
line with the readout less the true MER beside the 0.3 dB limit, and the
noise floor of the block that the difference implies, 10·log10 of the error
power that the readout holds beyond the true error. The line is reported,
not checked.

4.6 Gain changes
----------------

A gain-change test watches ``o_agc_gain`` at every clock from reset and keeps
the cycle of each change. It reads ``LOCK_STATE`` 32 times a symbol until a
read returns a state after FILL, and counts the changes from the end of that
read on. A change between the start of the last read that returned FILL or an
earlier state and the end of the first read past FILL may lie on either side
of the transition, and is counted as unsure. At the end of the run it reads
``GAIN_CHANGES``. The test passes when no change is counted, ``in_band`` is 0
and ``tuner`` lies between the changes counted and the changes counted plus
the unsure ones.

4.7 MER after a level step
--------------------------

The level step of ``top_2k_agc_step`` is applied at the ADC sample in the
middle of transmitted symbol S. ``MER_SYMBOL`` is read 8 times a symbol, and
each new value is taken as the MER of the last symbol that the equalizer
monitor has matched at that read. The reference level is the mean of the dB
values of symbols S−11 to S−4. It stops at S−4 because time interpolation
takes pilots from up to three symbols ahead, so the estimates of S−3 to S−1
already hold pilots taken after the step. Every symbol from S+8 to S+23 must then lie
within 1 dB of it, and the same rule is applied to the monitor's own MER of
those symbols (section 4). A symbol whose cells are all erased has no MER
and is left out of the rule and counted. The test fails when a symbol before
the step has no value, when ``MER_SYMBOL`` has no value for a symbol that the
monitor measured after S+7, or when no symbol after S+7 is measured.
4.8 Hold after lock
-------------------

Every rise of ``o_lock`` opens a hold of N + 4 symbol periods, where N is the
invariant period count of the interface specification (section 8.6). N is
taken at the rise as the larger count of the carrier and sampling loops,
from the ``CAR_DET`` and ``SAM_DET`` words that the firmware has written with
their byte strobes, or their reset values where it has written none or after
``i_rst_n``. At the reset values N is 20 and the hold lasts 24 symbol
periods. A test that calls ``env.finish()`` while a hold is open runs on to
its end with the scoreboard, the sink, the lock invariant checker and every
monitor at work, and reads ``LOCK_STATE`` every quarter symbol. The watchdog
is moved out to the end of the hold plus eight symbols.

A fall of ``o_lock`` inside a hold fails the test, unless the test declared
a cause before it. When a hold runs to its end, the packets delivered or
dropped from the first packet inside it to its end must number at least
floor(r·L) − 2, where r is the packet rate of the multiplex in packets per
symbol and L that time in symbols. The lock state machine enters LOCKED only
once the outer decoder delivers (interface specification, section 8.2), so
the first packet comes with the rise. The two packets allow for those cut by
the ends. A hold with no packet fails. The count is not checked where the
test stalled the sink (``sink.force_stall``) or declared a cause during the
hold.

A test declares a cause with ``env.allow_lock_loss(<cause>)`` before it
applies it. The declaration covers every fall of ``o_lock`` until ``o_lock``
rises again. With its second argument set it covers the whole run, and no
hold is waited for. The environment declares its own hard reset, soft reset
and retune, and ``change_multiplex`` declares the change. The tests declare
the causes below.

.. table:: Causes of a loss of lock declared by the tests

   ==================================================  ==================================================
   Test                                                Cause
   ==================================================  ==================================================
   top_2k_reset_apb, top_2k_hard_reset,                Hard reset, soft reset or retune through the
   top_2k_soft_reset, top_2k_flush_status,             environment
   top_8k_ir_drops, top_2k_stats_retune
   top_2k_retune, top_2k_auto_mode                     Change of multiplex
   top_2k_sfn_on, top_8k_sfn_on, top_2k_sfn_off,       Path switched on or off
   top_2k_echo_ng_on, top_8k_echo_ng_on,
   top_2k_pre_echo_on
   top_2k_fade, top_2k_signal_loss                     Fade or loss of the signal
   top_8k_carrier_step, top_2k_lock_wait,              Carrier step
   top_2k_relock_timeout
   top_2k_cover_carrier                                Carrier loop brought under ``loop_wait`` with a
                                                       threshold of 0
   top_2k_frame_timeout                                ``need_frame`` set without frame sync
   top_2k_stats                                        C/N lowered below the decoder threshold after the
                                                       third window
   top_2k_phase_noise, top_2k_rayleigh_nyquist         The whole run, because lock is only reported
   ==================================================  ==================================================

Each hold that ends prints a ``METRIC`` line with its start, length, N and
packet count, and ``env.finish()`` prints the number of holds completed and
of those cut by a fall.

4.9 Fading decode
-----------------

A Rayleigh test of ``cdm_doppler_test`` with ``record_fading`` set writes the
unit-boundary streams to ``boundary.txt`` and a record of the run to
``fading.txt`` in the output folder. The record holds one line at each rise
and fall of ``o_lock`` (sampled 16 times a symbol) and one at the end, each
with the symbol, the packets delivered and flagged, the bits checked and
wrong at the decoded-bit checker (section 4.4), the checker's alignment
and position, and the packets lost so far while locked and while not. A
jump in the packet numbers between two deliveries counts as lost while
locked only when ``o_lock`` was high at every sample since the earlier
delivery. Each change of the tuner word that the ADC applies is written
with the number of samples converted before it. The checker's spans and
wrong bits, and the ADC samples clipped, follow at the end.

``boundary.txt`` holds one line per beat of each stream of the table below,
and an F line in every clock of a reset or flush.

.. table:: Lines of the boundary dump

   ===  ==================================  =========================================
   Tag  Nets                                Fields after the tag
   ===  ==================================  =========================================
   W    ``win``                             first, re, im, seq
   N    ``bin``, carrier pass               first, carrier, re, im, seq
   R    ``rot``                             first, carrier, re, im, seq
   E    ``est``                             first, carrier, y re, y im, h re, h im,
                                            seq, est_valid
   Q    ``eq``                              first, z re, z im, csi, seq, sym_idx
   I    ``ir_req``                          first, address, re, im, seq
   P    ``ir``                              first, tap, re, im, seq
   X    ``extent``, at each change          valid, centre, span, shift
   ===  ==================================  =========================================

``fading_check.py`` locates every whole window of the W stream in the
model's baseband of the ADC capture (the first by the whole window, the
others by their first 256 samples within 64 samples of one period after the
last), and takes the transmitted symbol from its start. It then decodes the
capture with the model's own receiver at those windows, as listed below.

.. table:: Model decode at the block's windows

   ========================  ===================================================================
   Step                      Model
   ========================  ===================================================================
   Tuner                     Each ADC word divided by the gain of the tuner word in use, 1/16 dB
                             per LSB about 0x800, so that the tuner's steps are undone
   Carrier offset            Cyclic-prefix phase, integer search and continual-pilot rotation
                             over the whole capture
   Windows                   The block's start for each symbol it windowed, otherwise the
                             offset of the next windowed symbol. Each symbol is turned back to
                             its nominal frame, the window that starts at the end of its guard
   Pilot phase               From the transmitted symbol number
   Time interpolation        Linear over Ds = 4 on every third carrier, symbols with pilots on
                             both sides only
   Extent and set            Taps of the mean delay profile of the time-interpolated grid within
                             15 dB of its peak, read over Ng/2 ± Nu/6 of the nominal frame, the
                             set by the reset thresholds
   Frequency interpolation   The team's coefficient set, rotated to the centre of the extent
   Equalizer and metrics     Y/H, CSI against the mean \|H\| of the capture, the demapper's
                             5-bit soft metrics
   Decoding                  Viterbi over every valid symbol, in segments of 2,048 steps with
                             256 steps of the stream on each side, and the model's outer decoder
   ========================  ===================================================================

A lock period runs from a rise to the next fall or to the end. For each
period the check counts the block's packets and bits from the record and the
model's wrong bits at exactly the information bits that the block's checker
compared, and places the model's packets in the period by their sequence
numbers. It prints one ``METRIC`` line per period, the model's flagged
packets and wrong bits over the lock periods as the test's baseline, the
block's totals, and one line per burst of the block's bit errors (symbols with
errors, gaps of up to two symbols joined) with the model's errors and the
worst CSI-weighted MER of the block's equalized cells and of the model's on
those symbols. For every 16 symbols it also prints the MER of both and the
error of both channel estimates on the data cells against the channel that
the cells themselves carry (the received cell over the cell sent), so that a
designer can find the symbols where the block departs. The limits are those
of the verification plan (section 4.6). The model's wrong bits are counted on
the bits that both decoded, and the block's on every bit its checker
compared. The model leaves out the last three symbols and 128 bits of the
capture, so a period fails when more than 5 % of its checked bits lie
outside the model's decode. A period in which a packet was lost while
locked fails, and so does a period whose bit count disagrees with the spans
or a run with fewer than eight windows located. A test with a record leaves its whole-run flagged-packet limit
to the check, so that the model's figures are printed when it fails.

``fading_trace.py`` takes the output folder of a recorded run and prints one
row per windowed symbol, with the columns listed below, so that the first
boundary at which the block leaves the model can be read off. It runs the
same model decode as the check and judges nothing.

.. table:: Columns of the fading trace

   ==============  ================================================================
   Column          Content
   ==============  ================================================================
   off             Window start against the end of the symbol's guard, samples
   steps, Wrms     Tuner word changes inside the symbol and rms of the W stream
   Wfull, match    W samples at full scale and normalized match to the baseband
   fft_dB          N stream against a float FFT of the same window
   R_dB, Rdelay,   R stream against the model's cells after one gain and one
   Rgain           delay, that delay (the frame of the rotator) and that gain
                   in dB, which the model's level and tuner steps leave out
   y=R             Whether the estimator's cells equal the R stream
   Eerr            Estimate error of the block and of the model against the
                   channel that their own cells carry, dB
   paths           The two strongest taps of the block's estimate, of the
                   channel its cells carry and of the model's estimate, samples
   MER             CSI-weighted MER of the Q stream and of the model
   ==============  ================================================================

With ``--profiles`` the trace prints instead one row per impulse response:
the estimator's request (the time-interpolated grid of symbol t = s − 3)
against the model's linear time interpolation after one gain and one delay,
the peak tap power and its rise over the previous response, and the taps at
or above ``TIM_CFG.level`` (``--level``, reset 16) of the previous peak,
which is the rule of the tracking datasheet (section 6.3), and of the
response's own peak, each as delay in the rotated frame and level against
the peak. The changes of the extent are listed first.

Each ``cdm_doppler_test`` prints the window shift, ``EXTENT``, the guard fit,
``TIM_READING`` and the lock state every ``extent_interval`` symbols, and
once when it reports the loops at a loss of lock. A trace run sets the
interval with the plusargs ``+profile_interval`` and ``+profile_first``
where the test leaves it 0.

5. Tests
========

The tests are listed below. Unless a row says otherwise, a DUT test uses 2K,
guard 1/4, QPSK, rate 1/2 and an 8 MHz channel, where one symbol takes
92,160 cycles, and sink backpressure with 60% ready and rare long stalls.
Every DUT test requires each delivered packet to be correct and in order,
none flagged, and the checks of section 4.

.. table:: Top-level tests

   ====================  ========================================================  =====================================
   Test                  Stimulus                                                  Passes when
   ====================  ========================================================  =====================================
   tx_model_loopback     Transmitter and channel only, four captures: 2K QPSK      The reference receiver decodes every
                         1/2 8 MHz; 2K 16-QAM 3/4 guard 1/8 7 MHz with an echo,    packet correctly and in order, MER
                         −2.37 spacings, 28 dB C/N and DC; 2K 64-QAM 2/3 guard     of at least 50 dB (45 dB in 8K) on
                         1/16 5 MHz; 8K 64-QAM 7/8 guard 1/32 6 MHz                the noiseless captures
   tb_checkers           Soft-metric checker, scoreboard, sink and decoded-bit     Hand-worked metrics match, planted
                         checker on known inputs and planted faults                faults are caught, clean input passes
   tb_bad_tables         The team's table sets and bad_cp_2k.hex                   The sets pass and the bad set fails
   tb_channel            Channel models alone, DUT in reset                        The checks of section 2.4
   tb_lock_invariant     2K at +0.3 spacings and +20 ppm. Once locked the checker  No violation while a wrong channel
                         alone is handed a channel 0.05 spacings off, then one     has lasted one period less than
                         100 ppm off, then the first again with loop_wait 6 and    allowed, one when it has lasted two
                         7, with CAR_LOCK.threshold 4096 and 512, no channel and   more, none with the loop uncovered
                         a stage that declares no offset                           or the threshold raised, one
                                                                                   undecided per step without an
                                                                                   offset, none on the true channel,
                                                                                   lock held throughout, and the period
                                                                                   counts of section 8.6 for m = 4 to 8
   top_2k_qpsk           Noiseless                                                 Lock within 150 symbols, 24 packets
   top_2k_qpsk_awgn      10 dB C/N                                                 As above
   top_2k_qpsk_echo      Echo of 0.7 at 307 samples and 40°, inside the guard      As above
   top_2k_guard_1_8,     Guard 1/8, 1/16 and 1/32                                  As above
   _1_16, _1_32
   top_8k_guard_1_4,     8K at each guard                                          Lock within 100 symbols, 48 packets
   _1_8, _1_16, _1_32
   top_2k_16qam_2_3      16-QAM rate 2/3                                           Lock within 150 symbols, 48 packets
   top_2k_64qam_3_4      64-QAM rate 3/4                                           As above
   top_2k_16qam_5_6      16-QAM rate 5/6                                           As above
   top_2k_64qam_7_8      64-QAM rate 7/8                                           As above
   top_2k_5mhz, _6mhz,   5, 6 and 7 MHz channels                                   Lock within 150 symbols, 24 packets
   _7mhz
   top_2k_agc_step       30 dB C/N. The received level falls by 6 dB in the        24 packets after lock and 24 after
                         middle of transmitted symbol S while locked, and rises    each step, correct or flagged, lock
                         again in the middle of a later symbol                     held, o_agc_gain moved by the step
                                                                                   within 32 LSB, and the MER of every
                                                                                   symbol from S+8 to S+23 within 1 dB
                                                                                   of the mean over S−11 to S−4
                                                                                   (section 4.7)
   top_2k_lock_wait      LOCK_CFG.loop_wait 7 and need_frame 1,                    The states climb to LOCKED, LOOP is
                         TPS_CFG.frame_confirm 3 and TO_SYNC 280. After 12         left only with the three loop locks
                         packets the carrier offset steps to 0.04 spacings in the  and LOCKED only with frame sync.
                         middle of a symbol                                        After the step o_lock falls, the
                                                                                   state returns to LOOP with
                                                                                   RESTART_COUNT kept and lock_lost
                                                                                   raised, lock comes back within 80
                                                                                   symbols, NCO_WORD moves by 2621 ± 131
                                                                                   LSB and 12 packets follow. Packets
                                                                                   may be flagged or skipped only across
                                                                                   the relock
   top_2k_fifo_overflow  QPSK rate 7/8. The sink holds tready low for 14           Packets missing from the stream equal
                         symbols, twice                                            DROP_COUNT, 16 packets held, the
                                                                                   checks of section 4
   top_2k_reset_apb      Power-on reset, then i_rst_n and CTRL.soft_reset before   24 packets after the last reset
                         lock. A read, a write and the write after the clearing
                         write fall in the first cycle after each reset
   top_2k_hard_reset     i_rst_n under a packet, then an APB setup and an ADC      12 packets before and 12 after
                         sample in the first cycle after it
   top_2k_soft_reset     CTRL.soft_reset under a packet for 2 symbols, then an     As above
                         APB setup, an ADC sample and a ready sink in the first
                         cycle after the flush ends
   top_random            Mode, guard, constellation, rate and bandwidth drawn      As for the fixed test of the drawn
                         from the seed, on the seeds of ``seeds.txt`` (1 to 4)     mode
   top_2k_need_frame     LOCK_CFG.need_frame 1 with TO_SYNC and TPS_CFG at their   LOCKED with frame sync and no
                         reset values                                              restart, SYNC left within
                                                                                   (frame_confirm + 1) × 68 symbols,
                                                                                   24 packets
   ====================  ========================================================  =====================================

The feature tests below were added with the TPS, measurement and relock
work. Each also checks every packet as above.

.. table:: Feature tests

   ====================  ========================================================  =====================================
   Test                  Stimulus                                                  Passes when
   ====================  ========================================================  =====================================
   top_2k_tps            2K QPSK 1/2, frame numbers from 1                         Three frames or more across a
                                                                                   superframe boundary, no wrong bit,
                                                                                   frame sync within 136 symbols of
                                                                                   est_valid
   top_8k_tps            8K guard 1/32, frame_confirm 1, frame numbers from 2      As above with two frames
   top_2k_mer            2K 64-QAM 2/3, AWGN 40, 35, 30, 25 and 20 dB in one run   check.py: MER_AVERAGE within 0.3 dB
                                                                                   of the model at each step (section
                                                                                   4.2)
   top_8k_mer            8K 64-QAM 2/3 guard 1/32, the same five steps             As above
   top_2k_mer_qpsk,      2K QPSK 1/2 at 25 dB and 16-QAM 1/2 at 30 dB              As above
   top_2k_mer_16qam
   top_2k_stats          2K 16-QAM 1/2, STAT_CFG 16 symbols, six windows, three    check.py: every window rebuilt from
                         at 9.5 dB C/N and three from 7.2 dB, equalized cells,     the same data (section 4.1), seven
                         pairs and decoded bits written out                        counts equal in two reads
   top_2k_sensitivity    2K 64-QAM 2/3, lock at 30 dB C/N, then 17.8, 17.4, 17.0,  check.py: the reference receiver's
                         16.6 and 16.2 dB for 55 symbols each, 48 counted          BER crosses 2·10^-4 within 0.3 dB
                                                                                   of the block's, every point present
                                                                                   and every bit checked (section 4.4)
   top_2k_64qam_echo     2K 64-QAM 2/3 guard 1/4, noiseless, 0 dB echo at 461      Equalizer MER of 16 symbols after
                         samples                                                   lock at least 45 dB, readout within
                                                                                   0.3 dB of it
   top_8k_64qam_echo     8K 64-QAM 2/3 guard 1/4, noiseless, 0 dB echo at 1843     As above
                         samples
   top_2k_budget_echo    2K 64-QAM 2/3 guard 1/4, noiseless, 0 dB echo at 461      check.py: error power at each unit
                         samples, boundary streams written for 24 symbols after    boundary within the numeric budget
                         lock                                                      of the architecture description,
                                                                                   equalized MER at least 45 dB
   top_2k_budget_flat    As above, flat channel                                    As above
   top_2k_budget_held    The echo above, AGC_CFG.agc_target 0xE0 and               As above
                         AGC_LOCK.agc_hold written 1 after lock
   top_8k_budget_held    As top_2k_budget_held in 8K, echo at 1843 samples         As above
   top_2k_chest_noise    As top_2k_budget_flat with AWGN at 30 dB C/N              check.py: estimate error over cell
                                                                                   noise within 0.5 dB of the
                                                                                   reference model's on the capture
   top_8k_tps_echo       The channel above, frame_confirm 1, frame numbers from 3  One TPS frame latched with no wrong
                                                                                   bit
   top_2k_fade           2K 64-QAM 2/3, 35 dB C/N, signal off for 34 symbols       Lock falls and returns with no
                                                                                   restart, 60 packets after it, no
                                                                                   wrong unflagged packet
   top_2k_signal_loss    2K QPSK, 20 dB C/N, signal off for 60 symbols, every      Lock falls, lock_lost and o_irq
                         timeout 40                                                rise, at least one restart, relock
                                                                                   and 24 packets after the return
   top_2k_tps_acq        2K 16-QAM 3/4 guard 1/8. Firmware starts with QPSK 1/2,   The first TPS frame with good parity
                         all bit permutations loaded, frame_confirm 1, TO_SYNC     gives the sent constellation and
                         400                                                       rate, 24 packets follow. The symbol
                                                                                   of the first packet is reported
   top_5mhz_carrier_mer  2K QPSK at 5 MHz, 25 dB C/N, ADC DC offset of 40 codes,   Continual-pilot and TPS carriers read
                         per-carrier MER over 64 symbols                           not measured and no other carrier
                                                                                   does, scattered-pilot carriers within
                                                                                   0.3 dB of the others on average,
                                                                                   carrier 1671 within 2 dB of its ten
                                                                                   neighbours each side
   top_2k_capture        2K QPSK, 30 dB C/N. Captures of kind 0, 1 (twice, the     Each buffer equals a symbol that the
                         second from carrier 100 with stride 3) and 2              boundary monitor kept, capture_done
                                                                                   raised
   top_2k_retune         2K QPSK 1/2 guard 1/4, then 8K 16-QAM 3/4 guard 1/8 from  The packet on the stream completes,
                         a packet on the stream on, with new tables, TX_CFG and    LOCK_STATE CP_SEARCH when the flush
                         CTRL.retune                                               is seen, no restart, lock within 80
                                                                                   symbols, 24 packets of the new
                                                                                   multiplex
   top_2k_auto_mode      auto_mode 1 with wrong mode and guard in TX_CFG, then     Lock on both, LOCK_STATE CP_SEARCH
                         8K guard 1/16 with no register write                      at the first flush after the change,
                                                                                   one restart, 24 packets of the new
                                                                                   multiplex
   ====================  ========================================================  =====================================

The true-MER tests below share ``cdm_true_mer_test`` and its check (section
4.5). Each also checks every packet as above. The MER steps use
``MER_CFG.avg_log2`` 2, six symbols to settle after each step and the second
fresh average after that, as in section 4.3.

.. table:: True-MER and impulse-response tests

   =======================  =======================================================  =====================================
   Test                     Stimulus                                                 Passes when
   =======================  =======================================================  =====================================
   top_2k_true_mer          2K 64-QAM 2/3, flat, AWGN 40, 35, 30, 25 and 20 dB in    check.py: MER_AVERAGE and NOISE_VAR
                            one run                                                  within 0.3 dB of the true MER and
                                                                                     noise at each step
   top_8k_true_mer          8K 64-QAM 2/3 guard 1/32, the same five steps            As above
   top_2k_true_mer_echo     top_2k_true_mer through a 0 dB echo at 461 samples       As above
                            (0.9 Ng)
   top_8k_true_mer_echo     8K 64-QAM 2/3 guard 1/4, 0 dB echo at 1843 samples,      As above
                            the same five steps
   top_2k_true_mer_16qam    2K 16-QAM 1/2, flat, 30 dB                               As above
   top_2k_true_mer_qpsk     2K QPSK 1/2, flat, 25 dB                                 As above
   top_2k_true_carrier_mer  2K 64-QAM 2/3, flat, per-carrier MER over 256 symbols    check.py: every measured carrier
                            (``carrier_log2`` 8) at 35 and then 20 dB                within 0.3 dB of its true MER, the
                                                                                     flags right, the comb within 0.3 dB
                                                                                     of the true comb
   top_2k_true_mer_echo6    2K 64-QAM 2/3, 6 dB echo (amplitude 0.5012) at 154       As top_2k_true_mer
                            samples (0.3 Ng), AWGN 30, 25 and 20 dB in one run
   top_8k_ir_drops          8K QPSK 1/2 guard 1/32, ADC 100 ppm fast, a soft reset   IR_DROPS 0 after reset, while locked
                            after lock                                               and after relock, at least 10
                                                                                     profiles in 24 symbols before and
                                                                                     after the soft reset
   =======================  =======================================================  =====================================

No case reachable from the ports makes a request find the impulse-response
memory busy. By the FFT datasheet (section 6.4) a request at the tightest
window rate finds the memory free with more than 200,000 clocks to spare in
8K, and after a flush the estimator requests nothing until its estimate is
valid again, long after the 1,024-clock clear. ``top_8k_ir_drops`` therefore
expects a count of 0, and the counting itself is left to a unit test.

The tracking and acquisition tests share one class, ``cdm_channel_test`` of
``cdm_feature_pkg``, whose fields set the channel and the limits. Each
reports the lock symbol, the symbol at which lock was lost if it was, the
pre-Viterbi error count, and the flagged and delivered packets. The
acquisition tests also report the symbol of their first correct packet, and
the lock invariant checker reports the first rise of ``o_lock`` (section 4.1).

.. table:: Tracking and acquisition tests

   =======================  =======================================================  =====================================
   Test                     Stimulus                                                 Passes when
   =======================  =======================================================  =====================================
   top_2k_acq_p84           Guard 1/4, +8.4 spacings, +50 ppm, auto_mode             First correct packet within 140
                                                                                     symbols of reset, lock held for 10
   top_2k_acq_p84_1_32      Guard 1/32, +8.4 spacings, −50 ppm, start 2,345 samples  As above
                            in
   top_2k_acq_m84           Guard 1/32, −8.4 spacings, −50 ppm, start 777 samples    As above
                            into the stream
   top_2k_acq_m84_1_4       Guard 1/4, −8.4 spacings, +50 ppm, start 3,100 samples   As above
                            in
   top_2k_acq_p05           Guard 1/4, +0.5 spacing, −50 ppm, start 1,900 samples    As above
                            in
   top_2k_acq_p05_1_32      Guard 1/32, +0.5 spacing, +50 ppm, start 611 samples in  As above
   top_2k_acq_m75           Guard 1/32, −7.5 spacings, +50 ppm, start 1,234 samples  As above
                            in
   top_2k_acq_m75_1_4       Guard 1/4, −7.5 spacings, −50 ppm, start 1,500 samples   As above
                            in
   top_2k_drift             +0.1 spacing rising by 0.0025 a symbol                   Lock held for 60 symbols
   top_8k_ppm_p100          8K guard 1/32, +100 ppm                                  Lock within 80 symbols and held for 30
   top_8k_ppm_m100          8K guard 1/32, −100 ppm                                  As above
   top_2k_echo_guard        0 dB echo at 512 samples, the guard length               Lock held for 30 symbols
   top_2k_r1                Paths of equal power at 40 and 501 samples, no path at   Lock held for 60 symbols,
                            0                                                        LOOP_STATUS.win_shift unchanged over
                                                                                     the last 30
   top_2k_phase_noise       16-QAM, Wiener phase noise of 20 Hz linewidth, 30 dB     As above
                            C/N
   =======================  =======================================================  =====================================

The tests below run a static 0 dB echo beside the main path at 30 dB C/N,
with guard 1/4 and rate 2/3 programmed, 64-QAM in 2K and 16-QAM in 8K. The
name gives the echo delay in hundredths of Ng, rounded to a whole sample, or
in samples for ``top_2k_acq_echo_460``. Each must deliver its first correct
packet within 140 symbols of reset, lock within 40 symbols after that packet
and keep ``o_lock`` high for 30 symbols more, with 24 packets, correct or
flagged, none wrong, missing or repeated.

.. table:: Acquisition through strong echoes

   ========================  ==========  =======================  ======================
   Test                      Mode        Echo delay (samples)     Fraction of Ng
   ========================  ==========  =======================  ======================
   top_2k_acq_echo_050       2K          256                      0.5
   top_2k_acq_echo_060       2K          307                      0.6
   top_2k_acq_echo_070       2K          358                      0.7
   top_2k_acq_echo_080       2K          410                      0.8
   top_2k_acq_echo_090       2K          461                      0.9
   top_2k_acq_echo_095       2K          486                      0.95
   top_2k_acq_echo_460       2K          460                      0.898
   top_8k_acq_echo_050       8K          1024                     0.5
   top_8k_acq_echo_060       8K          1229                     0.6
   top_8k_acq_echo_070       8K          1434                     0.7
   top_8k_acq_echo_080       8K          1638                     0.8
   top_8k_acq_echo_090       8K          1843                     0.9
   top_8k_acq_echo_095       8K          1946                     0.95
   ========================  ==========  =======================  ======================

The tests below run 64-QAM 2/3 at guard 1/4 with no noise through a 0 dB
echo at a fractional delay, from a chosen transmitted symbol and a first ADC
instant a fraction of a sample into the signal. They share the class
``cdm_echo_start_test``. Each must lock within its limit of reset, hold
``o_lock`` for 30 symbols, deliver 24 packets, none wrong, missing or
repeated, and flag no packet after lock. The state, ``EXTENT`` and the first
correct packet are printed whether or not lock comes.

.. table:: Acquisition at echo start timings

   ============================  ====  ===========  ==========  ============  ============  ======================
   Test                          Mode  Echo delay   Echo phase  First symbol  First ADC     Limits from reset
                                       (samples)    (rad)                     sample
   ============================  ====  ===========  ==========  ============  ============  ======================
   top_2k_acq_echo_461_start     2K    460.8        0.67        51            1294.25       Lock and first correct
                                                                                            packet within 140
   top_8k_acq_echo_1843_start_a  8K    1843.2       2.76        0             5201.25       Lock within 80
   top_8k_acq_echo_1843_start_b  8K    1843.2       −1.26       0             5422.25       Lock within 80
   ============================  ====  ===========  ==========  ============  ============  ======================

``top_2k_acq_echo_461_start`` writes the registers below after the set-up,
and the 8K tests keep every register but the tables, the seeds and
``TX_CFG`` at reset.

.. table:: Registers of top_2k_acq_echo_461_start

   ==========  ============
   Register    Value
   ==========  ============
   ACQ_CFG     0x000114C0
   CAR_LOCK    0x00040400
   SAM_LOCK    0x00020200
   TIM_LOCK    0x00020010
   TIM_CFG     0x00001410
   ==========  ============

The tests below hold the restored figures of the implementation MER and of
the channel estimate, and count the gain changes after lock. The figures of
the first three are those measured before the tuner word was confined to the
guard between FFT windows. ``top_2k_64qam_echo`` and ``top_8k_64qam_echo``
print their figure beside the same earlier figure, and every budget test
prints its channel-estimate line beside the figure of the implementation
report.

.. table:: Restoration and gain-change tests

   ========================  ======================================  ======================================
   Test                      Stimulus                                Passes when
   ========================  ======================================  ======================================
   top_2k_64qam_echo_floor   As top_2k_64qam_echo                    As top_2k_64qam_echo, and the
                                                                     equalizer MER at least 60.9 dB
   top_8k_64qam_echo_floor   As top_8k_64qam_echo                    As top_8k_64qam_echo, and the
                                                                     equalizer MER at least 61.5 dB
   top_8k_budget_held_floor  As top_8k_budget_held                   As top_8k_budget_held, and the
                                                                     channel estimate line at most
                                                                     −53.3 dB
   top_2k_gain_static        2K 64-QAM 2/3, flat, 30 dB C/N, lock,   The rule of section 4.6, lock held,
                             60 packets and 64 more symbols          every packet correct
   top_8k_gain_static_echo   8K 64-QAM 2/3, 0 dB echo at 1843        As above
                             samples, 30 dB C/N, lock, 60 packets
                             and 24 more symbols
   ========================  ======================================  ======================================

The DUT tests also run the reference receiver on their capture (``check.py``)
to show that the stimulus itself was clean.

The tests below share the class ``cdm_hold_test`` of
``dv/top/cdm_hold_test.svh``. Each waits for the first lock and then holds
it, watching ``o_lock`` every eighth of a symbol. Every figure printed is
compared with its limit in the test. Unless a row says otherwise, a test uses
guard 1/4, rate 1/2 and 30 dB C/N, must lock within 150 symbols of the end of
the firmware set-up, and its Rayleigh paths are of equal mean power. No gap
is allowed in the packet stream. The path switch tests have a class of their
own (below).

.. table:: Fading and lock-hold tests

   ====================  ==================================================  ======================================
   Test                  Stimulus                                            Passes when
   ====================  ==================================================  ======================================
   top_2k_lorentz_2hz    2K 64-QAM 2/3, Wiener phase of 2 Hz linewidth       First correct packet within 140
                         (−85 dBc/Hz at 10 kHz)                              symbols of reset, lock held for 300,
                                                                             no packet flagged, 300 packets
   top_8k_lorentz_2hz    8K 16-QAM 2/3 guard 1/32, the same phase noise      Lock within 100 symbols, held for 60,
                                                                             no packet flagged, 100 packets
   top_8k_tuner_p100     8K guard 1/32, +100 ppm, tuner on its own           Lock within 80 symbols, held for 30,
                         oscillator (+0.82 spacings), noiseless              no packet flagged, 24 packets, and
                                                                             check.py
   top_8k_tuner_m100     As above at −100 ppm (−0.82 spacings)               As above
   ====================  ==================================================  ======================================

The Doppler, detector and profile tests share the class ``cdm_doppler_test``
of ``dv/top/cdm_doppler_test.svh``. The firmware follows the Doppler class
from ``DOPPLER`` (section 3) unless a row names the reset settings, one class
or a static channel, which keeps the reset settings. A readout test waits for
``DOPPLER.valid`` for 2^avg_log2 + 64 symbols at the reset ``DOPPLER_CFG``,
then reads it four times, ceil(2·2^avg_log2 / 3) symbols apart (171 symbols at
the reset value), so that the readings span two fills of the coherence sums.
The test fails when they span fewer than 2·2^avg_log2 symbols. Each reading is converted to Hz by
Ts = (Nu + Ng)/f_bb of the transmitted mode, guard and bandwidth, and must
lie within 20 % or 10 Hz of the largest Doppler that the channel's Rayleigh
paths declare, whichever is larger. A detector test writes the words of one
class with the register set-up, and after lock and 12 packets steps the
carrier in the middle of a symbol by twice the invariant threshold of the ``CAR_LOCK`` that
the firmware wrote. ``o_lock`` must be high at the step and fall within the
period count N of the ``CAR_DET`` that it wrote (interface specification, section 8.6). A switch
test switches a path on or off at the start of the second transmitted symbol
after 12 packets and 8 symbols of lock, and times the last rise of
``o_lock`` as ``cdm_hold_test`` does. It also prints every rise and fall of
``o_lock``, decoder restart, first packet after a rise and gap in the packet
numbers over the 40 symbols (30 in 8K) after the switch, so that lost packets
can be placed. Each lock period of a switch test, from a rise of ``o_lock`` to
its fall or to the end of the run, must deliver at least floor(rate·L) − 2
packets, L being its length in symbols and rate the packet rate of the
multiplex in packets per symbol. The hold tests hold from the first lock as ``cdm_hold_test``
does. Unless a row says otherwise, a test uses 2K, guard 1/4, QPSK 1/2, 30 dB
C/N and two Rayleigh paths of equal mean power, every packet must be correct
or flagged, a gap in the packet stream is allowed only where
``cdm_lock_periods`` allows one, and the lock invariant runs with the
settings the firmware wrote.
Every test of the table with Rayleigh paths, and top_2k_doppler_static,
also records its run and passes the fading check of section 4.9, with the
packet and bit-error limits of the verification plan (section 4.6).
top_2k_rayleigh_nyquist only reports the check's figures, apart from packets
lost while locked.

.. table:: Doppler, detector and profile anchor tests

   ===========================  ===============================================  ==================================
   Test                         Stimulus                                         Passes when
   ===========================  ===============================================  ==================================
   top_2k_doppler_readout_0,    Rayleigh paths at 0 and 250 samples, 0, 45,      Lock within 150 symbols, four
   _45, _100, _180              100 and 180 Hz                                   readings within the limit of the
                                                                                 verification plan (section 4.7)
   top_8k_doppler_readout       8K, Rayleigh paths at 0 and 1000 samples, 45 Hz  Lock within 100 symbols, as above
   top_2k_doppler_static        Static channel, 15 dB C/N                        Four readings below 576, the
                                                                                 moderate class
   top_2k_rayleigh_30_hold      64-QAM 2/3, paths at 0 and 250 samples, 30 Hz,   Lock held for 300 symbols from the
                                reset settings                                   first lock, 300 packets
   top_8k_rayleigh_10_hold      8K 64-QAM 2/3, paths at 0 and 1000 samples,      Lock within 100 symbols, held for
                                10 Hz, reset settings                            150, 150 packets
   top_2k_rayleigh_100          16-QAM, paths at 0 and 250 samples, 100 Hz       Lock held for 300 symbols, 300
                                                                                 packets
   top_2k_doppler_180           Paths at 0 and 250 samples, 180 Hz (0.4 of       Lock held for 300 symbols, 150
                                1/(2·Ds·Ts), 446 Hz)                             packets
   top_8k_doppler_45            8K 16-QAM, paths at 0 and 1000 samples, 45 Hz    Lock within 100 symbols, held for
                                (0.4 of the 8K bound, 112 Hz)                    150, 150 packets
   top_2k_detector_moderate     Static channel, moderate class, carrier step of  o_lock falls within N = 79 periods
                                0.075 spacings
   top_2k_detector_fast         Static channel, high class, carrier step of 0.1  o_lock falls within N = 150
                                spacings                                         periods
   top_2k_rayleigh_nyquist      16-QAM, paths at 0 and 250 samples, 446 Hz       Lock only reported. Gaps only
                                (1/(2·Ds·Ts)), 150 symbols after lock or after   where ``cdm_lock_periods`` allows,
                                150 symbols without it                           each lock period at least
                                                                                 floor(rate·L) − 2 packets, 12
                                                                                 packets
   top_2k_sfn_first_fade        16-QAM, paths at 0 and 410 samples (0.8·Ng),     Lock held for 300 symbols from the
                                20 Hz                                            first lock, 300 packets
   top_2k_nyquist_then_static   Paths of 1/√2 at 0 and 250 samples fading at     Lock within 140 symbols, no packet
                                446 Hz for the first 16 transmitted symbols,     flagged after it, 100 packets
                                then static with equal phase, high class, seeds
                                1 and 6
   top_2k_rayleigh_99_moderate  64-QAM 2/3, paths of 24 sinusoids at 0 and 250   Lock held for 300 symbols, 300
                                samples, 99 Hz, moderate class, TIM_CFG          packets
                                0x00008402, ACQ_CFG 0x000114C0, SAM_LOCK
                                0x00020200, TIM_LOCK 0x00020010
   ===========================  ===============================================  ==================================

The path switch, removed symbol, flat fade and reading sweep tests share the class
``cdm_switch_test`` of ``dv/top/cdm_switch_test.svh``. Each locks on a static
channel, waits for 12 packets and 8 symbols of lock, and then changes the
channel once, at the start of the second transmitted symbol after that. It
watches the block for 40 symbols after the change (30 in 8K, 20 for the 8K
removed symbol), judging ``o_lock`` in every clock and sampling
``CHEST_STATUS`` every sixteenth of a symbol, and it takes every packet in the
clock in which the scoreboard takes it. The scoreboard allows no gap, except after a removed symbol, where each
gap is counted (section 4). Unless a row says otherwise, a test runs 2K guard
1/4 64-QAM 2/3 at 30 dB C/N, locks within 150 symbols (100 in 8K) and ends
with at least 24 packets.

A window locator places every FFT window in the channel's output. The
channel keeps its last six symbols of output, and the first and last 64
samples of each window on the window-generator boundary are correlated with
it, 24 samples either side of the place that the previous window predicts, or
over the last four symbols when there is no prediction. A window is placed
when the mean of the two normalized correlations reaches 0.5, to a fraction
of a sample from the neighbours of the peak. A path of delay d then lies at
x = d + Ng − o in the frame of a window that starts o samples into its
symbol. The window fits when every path present for any sample that the
window or the guard before it reads lies at −1 ≤ x ≤ Ng + 1. The sample of
margin covers the fraction left by the front end's filters.

The checks of the path switch tests are listed below.

.. table:: Path switch checks

   ===========================  =====================================================================
   Check                        Rule
   ===========================  =====================================================================
   Lock time                    ``o_lock`` is low for at most 8 symbols in all after the switch, and
                                high at the end
   Lock cause                   ``o_lock`` is low in a clock only while the last window opened holds
                                a path outside its guard span, or from the first window F that fits
                                after one that does not until L clocks after the last beat of window
                                F + 2, L being 10,923 in 2K and 49,351 in 8K (interface
                                specification, section 8.4). An unplaced window counts as fitting.
   Packets                      No gap in the stream, and from the switch on at least
                                floor(rate·L) − 2 packets in L symbols, rate being packets per
                                symbol
   Flagged packets              Only codewords with a byte in the 12 symbols from the switch on.
                                Byte j of codeword n is air byte 204·n + j + (j mod 12)·204 − 2244,
                                and air byte a lies in symbol ⌊8·a / B⌋ for B information bits per
                                symbol.
   Pilot phase                  ``pilot_phase_ok`` 1 and ``pilot_phase_fail`` 0 in every sample
   ===========================  =====================================================================

The removed symbol tests take the samples of one whole transmitted symbol
from the transmitter and throw them away before the channel. Each gap in the
stream may lack only codewords with a byte in the removed symbol, counted
among the numbers between the correct packets on either side of it, because a
flagged packet carries no trusted number. In all, at most ⌈B / 1632⌉ + 1
packets may be missing for the B information bits of the removed symbol
(outer decoder datasheet, section 3.4), 2 in 2K QPSK 1/2 and 21 in 8K 64-QAM
7/8.

The bound on the new byte phase is counted as the outer decoder datasheet
counts it (section 3.4), from packet 0, the first packet of the new phase
whose bits are all decoded without error. A decoded-bit watch finds it. It
aligns the decoded bits with the transmitted information bits by an exact
match of 128 bits over the last six symbols sent, drops the alignment when a
block of 512 bits holds more than 128 wrong ones, and then aligns again every
4096 bits, so it follows the stream across the slip. Packet k starts at
information bit 8·(204·k − 2244), and packet 0 is the first whose 1632 bits lie
after the removed symbol and in one run of right bits. Every codeword from
codeword n of the new phase on, up to the last correct one, must leave
correct, and codeword n must have left correct, with
n = max(15, C − 1) + O − 1 (17 at the reset values), C being
``OUTER_CFG.sync_confirm`` and O ``OUTER_SYNC.sync_other`` as programmed. The
test watches on after its 40 symbols until the bits of packet n + 12 have
been decoded and one symbol more has passed, at most another 40 symbols
(20 in 8K). A run with no packet 0 fails.

No document bounds the time from the removal to packet 0, in which the
channel estimator finds the new pilot phase and refills its history and the
lock state machine relocks. The test prints that time, and it keeps a count
from the removal as well. Past the last codeword with a byte in the removed
symbol, at most D − 11 codewords may fail to leave correct, with
D = 26 + 8·⌈(O + max(0, C − 9)) / 8⌉, which is 23 codewords at the reset
values. A correct packet past the last such codeword must arrive. ``o_lock``
and the pilot phase are reported, not checked.

The flat fade test scales the signal ahead of the noise by −20 dB for 10
symbols, so C/N is 10 dB while it lasts. It passes with no gap in the
stream, at least floor(rate·L) − 2 packets from the fade on,
``RESTART_COUNT`` unchanged and no restart bit on the decoded stream.
``o_lock`` and the pilot phase are reported, not checked.

The reading sweep switches on a first path at delay 0 after lock, ahead of
one or two unit paths. The test writes ``TIM_ANCHOR.read_log2`` 5 itself once
the firmware set-up is done, whatever its reset value. It then reads
``TIM_READING.moves`` every 1/64 symbol. The anchor move must come within
2^(n+1) + 2 symbols of the last window jump since the switch, or of the switch
itself when there is none. A jump is a window move of more than 4.5 samples,
which restarts the reading gather (tracking unit datasheet, section 6.7). A
centroid comes every 2^n symbols (acquisition unit datasheet, section 5.1),
and the second one after the jump finds 2^(n−1) gathered profiles once the
next profile has ended, at most 2 symbols later. The test fails when no move
comes within that wait while a window since the last jump holds a path outside
its guard span. It judges from the first window placed after the wait,
whenever the move came, because the datasheets give no bound on when the
window fits again after a move. It then watches 24 symbols. It passes when
``EXTENT`` is valid and its span lies within 8 samples of the true spread,
which tells the true reading from the one modulo the profile period P = Nu/3,
when every window placed in those 24 symbols fits, when ``o_lock`` is low
only as the lock cause check of the path switch tests allows, and when every
codeword lying wholly in the symbols of those windows and delivered by the
end leaves correct. At least one such codeword must leave correct. Other gaps
in the stream are counted, not failed.

The tests are listed below.

.. table:: Path switch, removed symbol, flat fade and reading sweep tests

   ==========================  ===============================================  ==================================
   Test                        Change                                           Passes when
   ==========================  ===============================================  ==================================
   top_2k_sfn_on               A 0 dB static path at 461 samples (0.9·Ng)       Path switch checks
                               switched on
   top_8k_sfn_on               8K, the same at 1843 samples                     Path switch checks
   top_2k_sfn_off              The path at 461 samples present from the start   Path switch checks
                               and switched off
   top_2k_echo_ng_on,          A 0 dB static path at exactly Ng (512 or 2048    Path switch checks
   top_8k_echo_ng_on           samples) switched on, 2K and 8K
   top_2k_pre_echo_on          Main path delayed by 34 samples, a path 6 dB     Path switch checks
                               weaker at 0 switched on, 34 being
                               0.4·(P − Ng)/2 with P = Nu/3
   top_2k_weak_echo_on         A path 20 dB down at 51 samples (0.1·Ng)         Path switch checks
                               switched on, which leaves every window fitting
   top_2k_symbol_removed       QPSK 1/2, one symbol removed                     Removed symbol checks
   top_8k_symbol_removed       8K 64-QAM 7/8, one symbol removed                Removed symbol checks
   top_2k_flat_fade            Flat fade of 20 dB for 10 symbols                Flat fade checks
   top_2k_reading_250_m6,      QPSK 1/2, a first path at −6, 0 or +6 dB         Reading sweep checks
   top_2k_reading_250_0,       switched on 250 samples ahead of a unit path
   top_2k_reading_250_p6
   top_2k_reading_461_m6,      As above, 461 samples (0.9·Ng) ahead             Reading sweep checks
   top_2k_reading_461_0,
   top_2k_reading_461_p6
   top_2k_reading_512_m6,      As above, 512 samples (Ng) ahead                 Reading sweep checks
   top_2k_reading_512_0,
   top_2k_reading_512_p6
   top_2k_reading_three        QPSK 1/2, the first of three equal paths at 0,   Reading sweep checks
                               250 and 500 samples switched on
   ==========================  ===============================================  ==================================

6. Running
==========

6.1 Shared build
----------------

Every top-level test is built into one testbench, the file list
``dv/top/cdm_top.f`` with the module ``tb`` of ``dv/top/cdm_top_tb.sv``. Two
plusargs choose what a run does.

.. table:: Run-time plusargs

   ================  ==============================================================
   Plusarg           Meaning
   ================  ==============================================================
   +test=<name>      The registered test to run. An unknown name ends the run with
                     ``$fatal`` and lists the registered names.
   +seed=<n>         Seed of the APB driver's wait-state draws and of the sink's
                     backpressure (1 if absent)
   +outdir=<folder>  Folder of the capture files
   +list_tests       Print every registered name and end
   ================  ==============================================================

``make test`` builds the testbench once, by a run with ``+list_tests``, and
then runs the chosen tests side by side, ``JOBS`` at a time, each with
``+outdir=build/tests/<name>``. The simulator keeps the build in
``build/tests/top_cache`` and every run with the same options reuses it. The
random-start runs use other simulator options, so they share a second build.
A folder with a ``test.svh`` whose test is not registered fails, and so does
every top-level test when the build fails. ``make test TESTS=top_2k`` runs the
tests whose names contain ``top_2k``. In Verilator the same file list builds
with ``verilator --binary --timing --assert -f dv/top/cdm_top.f --top-module
tb``, and the model runs with ``+test=<name>``.

The testbench never relies on the DUT's initial values. Tests whose folder
holds ``random_init.txt`` (``top_2k_qpsk`` and ``top_2k_soft_reset``) run a
second time, as ``<name>@random``, with every register of ``cdm_demod``
started from random values. A test whose folder holds ``seeds.txt`` runs once
per seed listed there, as ``<name>@seed<n>`` with ``+seed=<n>``, in place of
the run's own seed.

6.2 Adding a test
-----------------

A test is a class derived from ``cdm_top_test`` (``cdm_env_pkg``), named as
its folder under ``dv/top``. The files of a test are listed below.

.. table:: Files of a top-level test

   ==============================  =========  ===========================================================
   File                            Needed     Content
   ==============================  =========  ===========================================================
   dv/top/<name>/test.svh          Yes        Class ``<name>``. Its constructor calls ``super.new("<name>")``
                                              and may change ``watchdog_cycles``. Its task ``body()`` runs
                                              the test.
   dv/top/cdm_top_tests.sv         Yes        One ``include`` line for the file above and one
                                              ``CDM_TOP_TEST(<name>)`` line in ``create``, which registers it
   dv/top/<name>/check.py          No         Run with the output folder as its argument after the
                                              simulation passes. Exit 0 passes.
   dv/top/<name>/gen.py            No         Run with the output folder as its argument before the
                                              simulation
   dv/top/<name>/random_init.txt   No         Name of the module whose registers start random in the
                                              second run
   dv/top/<name>/seeds.txt         No         Seeds on which the test runs, one run each
   ==============================  =========  ===========================================================

A test of one transmission mode derives from ``cdm_mode_test`` and sets
``mode``, ``guard``, ``bandwidth``, ``constellation``, ``rate``,
``min_packets`` and ``lock_symbols`` in its constructor. It can add channel
stages in ``add_channel()`` and a step after the first packets in
``stimulus()``, and its watchdog follows from the symbol length. Any other DUT
test takes its environment from ``new_env()``, sets the fields of
``env.config_h`` (mode, guard, bandwidth, constellation, rate, seeds), calls
``env.build()``, adds channel stages to ``env.source.channel``, and calls
``env.start()``. It then waits with ``wait_lock`` and ``wait_packets`` and
ends with ``env.finish(<least packets>)``, which applies the checks of section
4 and prints ``TEST PASSED`` only when every count is zero. A test that
returns without printing it has failed. ``tb`` stops a run that passes
``watchdog_cycles`` clock cycles (24,000,000 by default) with ``$fatal``.
A test that applies a change which may take lock away (a channel switch, a
reset, a lock setting) calls ``env.allow_lock_loss()`` before it, so that
the hold after lock of section 4.8 lets ``o_lock`` fall.

Every test must also build in Verilator, because ``make coverage`` builds the
same file list there, and one test that does not build stops every
top-level test. ``verilator --lint-only --timing -f dv/top/cdm_top.f
--top-module tb`` checks this in about a minute. Verilator 5.052 takes no
method call on a cast and knows the built-in semaphore only as
``std::semaphore``.

Tests of the testbench itself use the same build. The DUT is then held in
reset, and a test that drives a transport stream in place of the DUT uses the
free interfaces ``free_pins`` and ``free_ts``, which reach no DUT port.

7. Limitations
==============

The reference model decodes a capture as one block. Its tracking loops run
when the sidecar sets ``track`` (a sampling offset or a drift), so the
acquisition, drift and 8K sampling-offset tests have a ``check.py``, but the
tests with Rayleigh paths, phase noise, a fade, a lost signal, a switched
path or a change of multiplex have none. The tuner oscillator tests have one,
because the model acquires the carrier offset blindly. The lock invariant checker reads the channel's offset
at the sample that the channel produces last, which the IF converter's filter
holds 32 baseband samples ahead of the ADC instant, and it does not allow for
the front end's latency. At the drift of ``top_2k_drift`` that lead is worth
3·10^-5 spacings. Its thresholds follow the transmitted mode and guard, not
those the block detected. The lock state is seen only through ``LOCK_STATE`` reads every quarter
symbol, so a state held for less than that can pass unseen by the lock-state
cover point.
