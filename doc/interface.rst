==========================================
Chertsey-DEMOD Interface Specification
==========================================

1. Design
=========

``cdm_demod`` is one DVB-T-class demodulator channel. It takes real IF
samples from an ADC, drives the tuner gain, and delivers 188-byte transport
packets on an AXI4-Stream master. Firmware configures and monitors it through
an APB4 slave, which also loads the configuration tables that the standard
leaves to the receiver (pilot and TPS carrier positions, symbol and bit
interleaver permutations, interpolator coefficients). An interrupt line and a
lock output report progress.

Everything here is seen at the ports of ``cdm_demod``. The block has one clock
(``i_clk``, 2304/7 MHz) and one synchronous active-low reset (``i_rst_n``).
Every input is sampled on the rising edge of ``i_clk`` and every output
changes only after it. A cycle is one period of ``i_clk``. In the timing
statements below, cycle W denotes the completing cycle of an APB write (the
cycle in which PSEL, PENABLE and PREADY are high).

Numbers are decimal unless written with a 0x prefix. Register and table
addresses are byte addresses.

2. Ports
========

2.1 Port list
-------------

The top-level ports are listed below.

.. table:: Top-level ports

   ==============  =====  =====  ==============================================================
   Port            Dir    Width  Function
   ==============  =====  =====  ==============================================================
   i_clk           in     1      Clock, 2304/7 MHz
   i_rst_n         in     1      Synchronous reset, active low
   i_adc_valid     in     1      ADC sample strobe
   i_adc_data      in     12     Real IF sample, two's complement
   o_agc_gain      out    12     Tuner gain word, 1/16 dB per LSB, higher is more gain
   o_agc_update    out    1      One-cycle pulse when o_agc_gain changes
   i_psel          in     1      APB select
   i_penable       in     1      APB enable
   i_pwrite        in     1      APB write, 1 for a write
   i_paddr         in     18     APB byte address
   i_pwdata        in     32     APB write data
   i_pstrb         in     4      APB write strobes, bit n for i_pwdata[8n+7:8n]
   i_pprot         in     3      APB protection, ignored
   o_pready        out    1      APB ready
   o_prdata        out    32     APB read data
   o_pslverr       out    1      APB error
   o_irq           out    1      Interrupt, level, active high
   o_lock          out    1      Demodulator locked
   o_ts_tvalid     out    1      Transport stream valid
   i_ts_tready     in     1      Transport stream ready
   o_ts_tdata      out    8      Transport stream byte
   o_ts_tlast      out    1      Last (188th) byte of a packet
   o_ts_tuser      out    2      Bit 0 start of packet, bit 1 uncorrectable packet
   ==============  =====  =====  ==============================================================

2.2 ADC input and tuner gain
----------------------------

A sample is taken in every cycle in which ``i_adc_valid`` is high. The nominal
rate is one sample every 9 cycles, and the block accepts a sample at most
every 9 cycles with no backpressure. A strobe closer than 9 cycles to the
previous one is outside this specification. Samples that arrive while
``i_rst_n`` is low or while the datapath is flushed (section 7) are discarded.

``o_agc_gain`` changes only in a cycle in which ``o_agc_update`` is high, and
``o_agc_update`` is high for exactly one cycle per change. While
``AGC_LOCK.agc_hold`` is 1 the word does not change except by a restart
through AGC, a soft reset or clearing ``acq_enable`` (section 8.3), which
return it to ``AGC_INIT.agc_gain_init``.

Once FFT windows run, a new word is given only at ADC instants whose samples
reach the FFT in the guard after a window, so that a step of the tuner gain
never falls inside an FFT window. The front-end datasheet (section 4.7) gives
these instants. They assume a tuner that applies the word from the next ADC
sample on. Before the first window after a reset or flush, and once no
window has started for 16,383 baseband samples, a new word is given at once.
A restart, a soft reset and clearing ``acq_enable`` give their word at once
too.

2.3 APB4 slave
--------------

The slave follows the AMBA APB4 protocol with an 18-bit byte address and
32-bit data. ``i_paddr[1:0]`` and ``i_pprot`` are ignored, so every access
addresses the whole 32-bit word at ``i_paddr[17:2]``. The master must hold
``i_psel``, ``i_pwrite``, ``i_paddr``, ``i_pwdata`` and ``i_pstrb`` stable
from the setup cycle (PSEL high, PENABLE low) until the completing cycle, as
the protocol requires.

Read data is taken in the setup cycle. A write takes effect at the end of the
completing cycle, so its effect is visible from cycle W+1 on. Byte lanes
whose ``i_pstrb`` bit is low are not written, and the bits of those lanes keep
their value. ``o_prdata`` is valid only in the completing cycle of a read and
is 0 in every other cycle and on every error. ``o_pslverr`` is valid only in
the completing cycle and is 0 in every other cycle.

The number of wait states depends on the target.

.. table:: APB wait states

   ==============================================  ==============================================
   Target                                          Wait states
   ==============================================  ==============================================
   Registers, position lists, any access that      0
   answers PSLVERR for its address or value
   Table bank, read or write with every strobe     1 to 17, one bank cycle
   high
   Table bank, write with some strobes low         2 to 34, a read and a write bank cycle
   Table bank, write with every strobe low         0, nothing is written
   ==============================================  ==============================================

A bank serves the access in a cycle that its own datapath leaves free and
answers within 16 cycles of the request, so a bank cycle adds 1 to 17 wait
states. A bank that has not answered after 64 cycles is a fault of the bank.
The slave then ends the access with PSLVERR, and a write may or may not have
taken place.

An access answers PSLVERR, and changes nothing, in the cases below.

* The address falls in no register or table of the address map (section 3),
  including unassigned register offsets.
* The access writes the per-carrier MER window or the capture buffer, which
  are read only.
* The word offset lies beyond the length of its table.
* A write would leave an illegal value in a field (section 4.3). The check is
  made on the value after the strobes are applied, so a field in a lane whose
  strobe is low keeps its value and raises no error. This also holds for a
  seed or the TPS sync word while it still has its reset value of 0.

A write to a read-only register or field is ignored and answers OKAY. Write-only
bits read 0. Reserved bits read 0 and ignore writes.

2.4 Transport stream
--------------------

The transport stream follows AXI4-Stream. A byte moves in every cycle in
which ``o_ts_tvalid`` and ``i_ts_tready`` are high. Once ``o_ts_tvalid`` is
high it stays high, with ``o_ts_tdata``, ``o_ts_tlast`` and ``o_ts_tuser``
stable, until the byte moves. A packet is 188 bytes, ``o_ts_tuser[0]`` is high
on the first byte only, ``o_ts_tlast`` on the last only, and ``o_ts_tuser[1]``
is constant over the packet. The first byte of every packet is 0x47. A packet
whose ``o_ts_tuser[1]`` is 1 was uncorrectable and has its transport error
indicator (bit 7 of its second byte) set.

Once the first byte of a packet has been shown, the packet completes, whatever
happens to the datapath, except for ``i_rst_n``. No partial packet is ever
shown. ``i_ts_tready`` may be held low for any time. The block then holds up
to 16 whole packets, and a packet that finds no room is dropped whole
(section 9).

2.5 Interrupt and lock
----------------------

``o_irq`` is high while any bit of ``IRQ_STATUS`` is 1 (section 6). It is a
registered output and changes in the cycle after the event or the write that
changes ``IRQ_STATUS``. ``o_lock`` is high while the lock state machine is
in LOCKED and the latest profile fits the guard span (section 8.4). It is a
registered output and equals ``LOCK_STATE.lock``.

3. Address map
==============

The 18-bit address space holds registers and tables in 32-bit words. Tables
held in flops inside the control unit answer like registers. The other tables
sit in banks inside the units that read them and are reached over an internal
bus, so accesses to them have wait states (section 2.3).

.. table:: Address map

   ===================  =====================================  =======  ===========  ===============
   Byte address         Contents                               Words    Entry bits   Held in
   ===================  =====================================  =======  ===========  ===============
   0x00000 to 0x00FFF   Registers (section 4)                  --       32           control
   0x02000              Continual-pilot positions, 2K          45       12:0         control, flops
   0x02400              Continual-pilot positions, 8K          177      12:0         control, flops
   0x02800              TPS carrier positions, 2K              17       12:0         control, flops
   0x02C00              TPS carrier positions, 8K              68       12:0         control, flops
   0x04000              Bit permutation, QPSK                  252      9:0          demapper bank
   0x04800              Bit permutation, 16-QAM                504      9:0          demapper bank
   0x05000              Bit permutation, 64-QAM                756      9:0          demapper bank
   0x08000              Symbol interleaver H(q), 2K            1512     12:0         demapper bank
   0x10000              Symbol interleaver H(q), 8K            6048     12:0         demapper bank
   0x20000              Interpolator coefficients              2048     see 5.4      estimator bank
   0x30000              Per-carrier MER, read only             6817     31, 15:0     equalizer bank
   0x38000              Capture buffer, read only              4096     31:0         equalizer bank
   ===================  =====================================  =======  ===========  ===============

Table word i lies at byte address base + 4i. Every address not listed and the
words of each table past its length answer PSLVERR. A write to the per-carrier
MER window or the capture buffer answers PSLVERR and changes nothing.

Word k of the per-carrier MER window holds carrier k. Bits 15:0 give its MER
in 1/256 dB and bit 31 is 1 when the carrier held no data cell in the
measurement (not measured). Word i of the capture buffer holds the real part
of the i-th captured value in bits 31:16 and the imaginary part in bits 15:0,
both two's complement at the scale of the captured stream.

4. Registers
============

4.1 Register map
----------------

The registers and their reset values are listed below. Offsets not listed
answer PSLVERR.

.. table:: Register offsets

   ======  ==================  ===============================================  ==========
   Offset  Register            Function                                         Reset
   ======  ==================  ===============================================  ==========
   0x000   ID                  Block identification                             0x43440100
   0x004   CTRL                Datapath control                                 0x00000000
   0x008   LOCK_STATE          Lock state machine                               0x00000000
   0x00C   RESTART_COUNT       Acquisition restarts                             0x00000000
   0x010   IRQ_RAW             Interrupt events, unmasked                       0x00000000
   0x014   IRQ_STATUS          Interrupt events, masked                         0x00000000
   0x018   IRQ_ENABLE          Interrupt enables                                0x00000000
   0x01C   LOCK_CFG            Lock conditions                                  0x00000070
   0x020   TX_CFG              Transmission parameters                          0x00000030
   0x024   GAIN_HOLD           Gain hold after the estimate fill                0x00C00820
   0x030   AGC_CFG             Tuner AGC loop                                   0x040A00E0
   0x034   AGC_LOCK            Tuner AGC lock and hold                          0x0C000010
   0x038   AGC_INIT            Tuner AGC initial gain                           0x00000800
   0x03C   BB_CFG              In-band digital gain                             0x00000157
   0x040   ACQ_CFG             Cyclic-prefix correlator                         0x020214C0
   0x044   INT_CFG             Integer offset search                            0x00000020
   0x048   CHEST_CFG           Channel estimator                                0x04000000
   0x04C   OUTER_CFG           Viterbi and outer decoder                        0x00000314
   0x050   ED_SEED             Energy dispersal                                 0x00000000
   0x054   TPS_SYNC            TPS frame sync                                   0x00000000
   0x058   TPS_CFG             TPS frame sync                                   0x00170202
   0x05C   OUTER_SYNC          Outer sync hold                                  0x00000380
   0x060   TICK_CLOCKS         Timeout tick before FFT windows run              0x00016800
   0x064   TO_AGC              Timeout, AGC settling                            0x000000C8
   0x068   TO_CP               Timeout, cyclic-prefix search                    0x000000C8
   0x06C   TO_INT              Timeout, integer search                          0x000000C8
   0x070   TO_LOOP             Timeout, loop convergence and pilot phase        0x000000C8
   0x074   TO_FILL             Timeout, channel estimate fill                   0x000000C8
   0x078   TO_SYNC             Timeout, outer sync                              0x00000100
   0x080   FE_STATUS           Front end status                                 0x08000000
   0x084   FE_CLIP_COUNT       ADC clips                                        0x00000000
   0x088   ACQ_STATUS          Acquisition status                               0x00000000
   0x08C   FFT_OVERRUN         FFT overruns                                     0x00000000
   0x090   CHEST_STATUS        Channel estimator status                         0x00000000
   0x094   SDM_ERASED          Erased symbols                                   0x00000000
   0x098   BER_ERRORS          Pre-Viterbi errors                               0x00000000
   0x09C   BER_BITS            Pre-Viterbi compared bits                        0x00000000
   0x0A0   OUTER_STATUS        Outer decoder status                             0x00000000
   0x0A4   PACKET_COUNT        Packets                                          0x00000000
   0x0A8   CORRECTED_BYTES     RS corrected bytes                               0x00000000
   0x0AC   CORRECTED_BITS      RS corrected bits                                0x00000000
   0x0B0   UNCORRECTABLE       RS failures                                      0x00000000
   0x0B4   DROP_COUNT          FIFO drops                                       0x00000000
   0x0B8   GAIN_CHANGES        Gain changes after the estimate fill             0x00000000
   0x0C0   TPS_STATUS          TPS and frame status                             0x00000000
   0x0C4   TPS_BITS0           TPS bits s1 to s32                               0x00000000
   0x0C8   TPS_BITS1           TPS bits s33 to s64                              0x00000000
   0x0CC   TPS_BITS2           TPS bits s65 to s67                              0x00000000
   0x0D0   TPS_FRAMES          TPS frames latched                               0x00000000
   0x100   CAR_GAIN            Carrier loop gains                               0xA6045202
   0x104   CAR_LOCK            Carrier loop lock detector                       0x00180400
   0x108   CAR_ERROR           Carrier loop error                               0x00000000
   0x10C   CAR_INTEG           Carrier loop integrator                          0x00000000
   0x110   SAM_GAIN            Sampling loop gains                              0xF403F202
   0x114   SAM_LOCK            Sampling loop lock detector                      0x00080200
   0x118   SAM_ERROR           Sampling loop error                              0x00000000
   0x11C   SAM_INTEG           Sampling loop integrator                         0x00000000
   0x120   TIM_GAIN            Timing loop gains                                0xFF02FF01
   0x124   TIM_LOCK            Timing loop lock detector                        0x00080010
   0x128   TIM_ERROR           Timing loop error                                0x00000000
   0x12C   TIM_INTEG           Timing loop integrator                           0x00000000
   0x130   TIM_CFG             Timing loop and extent                           0x00008410
   0x134   LOOP_STATUS         Tracking loop status                             0x00000000
   0x138   EXTENT              Measured channel extent                          0x00000000
   0x13C   NCO_WORD            Applied NCO word                                 0x00000000
   0x140   SFO_WORD            Applied sampling trim                            0x00000000
   0x144   INTERP_THR0         Interpolator set thresholds                      0x00400020
   0x148   INTERP_THR1         Interpolator set threshold                       0x00000100
   0x150   CAR_DET             Carrier error accumulation and detector window   0x00000004
   0x154   SAM_DET             Sampling error accumulation and detector window  0x00000004
   0x158   DOPPLER             Measured Doppler spread                          0x00000000
   0x15C   DOPPLER_CFG         Doppler measurement                              0x00000008
   0x160   TIM_ANCHOR          Profile read-range anchor                        0x00100540
   0x164   TIM_READING         Profile reading by the correlator centroid       0x00000000
   0x180   MER_CFG             MER measurement                                  0x00010402
   0x184   MEAS_CMD            Measurement commands                             0x00000000
   0x188   MER_CORR0           MER correction, QPSK and 16-QAM                  0x00000000
   0x18C   MER_CORR1           MER correction, 64-QAM                           0x00000000
   0x190   MER_SYMBOL          MER of the last symbol                           0x00000000
   0x194   MER_AVERAGE         Averaged MER                                     0x00000000
   0x198   MER_SIGNAL          MER signal sum                                   0x00000000
   0x19C   MER_ERROR           MER error sum                                    0x00000000
   0x1A0   NOISE_VAR           Noise variance                                   0x00000000
   0x1A4   MEAS_STATUS         Measurement status                               0x00000000
   0x1A8   EST_NOISE0          Estimate noise correction, set 0                 0x80000000
   0x1AC   EST_NOISE1          Estimate noise correction, set 1                 0x80000000
   0x1B0   CAPTURE_CFG         Capture buffer                                   0x00000100
   0x1B4   EST_NOISE2          Estimate noise correction, set 2                 0x80000000
   0x1B8   EST_NOISE3          Estimate noise correction, set 3                 0x80000000
   0x1BC   IR_DROPS            Impulse-response requests dropped                0x00000000
   0x1C0   STAT_CFG            Statistics window                                0x00000044
   0x1C4   STAT_BER_ERRORS     Statistics, channel bit errors                   0x00000000
   0x1C8   STAT_BER_BITS       Statistics, compared bits                        0x00000000
   0x1CC   STAT_RS_BYTES       Statistics, corrected bytes                      0x00000000
   0x1D0   STAT_RS_BITS        Statistics, corrected bits                       0x00000000
   0x1D4   STAT_UNCORRECTABLE  Statistics, uncorrectable packets                0x00000000
   0x1D8   STAT_PACKETS        Statistics, packets                              0x00000000
   0x1DC   STAT_DROPS          Statistics, dropped packets                      0x00000000
   ======  ==================  ===============================================  ==========

.. table:: Control, lock state and interrupt registers

   =============  =====  ============  ======  ======  =============================================================================================
   Register       Bits   Field         Access  Reset   Meaning
   =============  =====  ============  ======  ======  =============================================================================================
   ID             31:16  device        RO      0x4344  Device code
   ID             15:8   major         RO      0x1     Major revision
   ID             7:0    minor         RO      0x0     Minor revision
   CTRL           2      acq_enable    RW      0x0     1 runs the lock state machine, 0 holds it in IDLE
   CTRL           1      retune        WO      0x0     Write 1 to flush the datapath and restart from the correlator
   CTRL           0      soft_reset    RW      0x0     1 holds the datapath in flush
   LOCK_STATE     8      lock          RO      0x0     Copy of o_lock
   LOCK_STATE     2:0    state         RO      0x0     Lock state (section 8)
   RESTART_COUNT  31:0   count         RO      0x0     Restarts by timeout, integer search failure or mode change
   IRQ_RAW        7      stat_done     RO      0x0     Statistics window latched
   IRQ_RAW        6      mer_done      RO      0x0     Per-carrier MER result ready
   IRQ_RAW        5      capture_done  RO      0x0     Capture buffer filled
   IRQ_RAW        4      tps_frame     RO      0x0     TPS bits of a frame latched
   IRQ_RAW        3      ber_done      RO      0x0     Statistics (BER) window done
   IRQ_RAW        2      fifo_drop     RO      0x0     Packet dropped at the full FIFO
   IRQ_RAW        1      lock_lost     RO      0x0     Left the LOCKED state
   IRQ_RAW        0      lock_gained   RO      0x0     Entered the LOCKED state
   IRQ_STATUS     7      stat_done     W1C     0x0     IRQ_RAW.stat_done and IRQ_ENABLE.stat_done
   IRQ_STATUS     6      mer_done      W1C     0x0     IRQ_RAW.mer_done and IRQ_ENABLE.mer_done
   IRQ_STATUS     5      capture_done  W1C     0x0     IRQ_RAW.capture_done and IRQ_ENABLE.capture_done
   IRQ_STATUS     4      tps_frame     W1C     0x0     IRQ_RAW.tps_frame and IRQ_ENABLE.tps_frame
   IRQ_STATUS     3      ber_done      W1C     0x0     IRQ_RAW.ber_done and IRQ_ENABLE.ber_done
   IRQ_STATUS     2      fifo_drop     W1C     0x0     IRQ_RAW.fifo_drop and IRQ_ENABLE.fifo_drop
   IRQ_STATUS     1      lock_lost     W1C     0x0     IRQ_RAW.lock_lost and IRQ_ENABLE.lock_lost
   IRQ_STATUS     0      lock_gained   W1C     0x0     IRQ_RAW.lock_gained and IRQ_ENABLE.lock_gained
   IRQ_ENABLE     7      stat_done     RW      0x0     Enable
   IRQ_ENABLE     6      mer_done      RW      0x0     Enable
   IRQ_ENABLE     5      capture_done  RW      0x0     Enable
   IRQ_ENABLE     4      tps_frame     RW      0x0     Enable
   IRQ_ENABLE     3      ber_done      RW      0x0     Enable
   IRQ_ENABLE     2      fifo_drop     RW      0x0     Enable
   IRQ_ENABLE     1      lock_lost     RW      0x0     Enable
   IRQ_ENABLE     0      lock_gained   RW      0x0     Enable
   LOCK_CFG       6:4    loop_wait     RW      0x7     Loop lock detectors that LOOP waits for and LOCKED keeps, bit 0 carrier, 1 sampling, 2 timing
   LOCK_CFG       0      need_frame    RW      0x0     1 makes SYNC also wait for TPS frame sync
   =============  =====  ============  ======  ======  =============================================================================================

.. table:: Configuration registers

   ==========  =====  ===============  ======  =====  ================================================================================
   Register    Bits   Field            Access  Reset  Meaning
   ==========  =====  ===============  ======  =====  ================================================================================
   TX_CFG      24     auto_mode        RW      0x0    1 takes mode and guard from the correlator
   TX_CFG      18:16  rate             RW      0x0    0 1/2, 1 2/3, 2 3/4, 3 5/6, 4 7/8, 5 to 7 illegal
   TX_CFG      13:12  constellation    RW      0x0    0 QPSK, 1 16-QAM, 2 64-QAM, 3 illegal
   TX_CFG      9:8    bandwidth        RW      0x0    0 8 MHz, 1 7 MHz, 2 6 MHz, 3 5 MHz
   TX_CFG      5:4    guard            RW      0x3    0 1/32, 1 1/16, 2 1/8, 3 1/4
   TX_CFG      0      mode             RW      0x0    0 2K, 1 8K
   GAIN_HOLD   23:16  tuner_band       RW      0xC0   Level band beyond which the tuner word moves after fill, 1/64 dB
   GAIN_HOLD   15:8   bb_hyst          RW      0x8    Hysteresis of the in-band hold band, 1/64 dB
   GAIN_HOLD   7:0    bb_band          RW      0x20   Level band within which the in-band gain holds after fill, 1/64 dB
   AGC_CFG     27:24  agc_gain_shift   RW      0x4    Loop gain, 2^-n
   AGC_CFG     19:16  agc_window_log2  RW      0xA    Power window, 2^n ADC samples
   AGC_CFG     11:0   agc_target       RW      0xE0   ADC power target, 1/16 dB below full scale
   AGC_LOCK    27:24  dc_shift         RW      0xC    DC removal time constant, 2^n ADC samples
   AGC_LOCK    16     agc_hold         RW      0x0    1 freezes o_agc_gain
   AGC_LOCK    7:0    agc_lock_band    RW      0x10   Lock band around the target, 1/16 dB
   AGC_INIT    11:0   agc_gain_init    RW      0x800  o_agc_gain after reset and after a restart through AGC
   BB_CFG      11:0   bb_target        RW      0x157  In-band RMS target after the channel filter
   ACQ_CFG     27:24  acq_avg_log2     RW      0x2    Fractional offset average, 2^n symbols
   ACQ_CFG     19:16  acq_confirm      RW      0x2    Consistent periods to win
   ACQ_CFG     15:8   acq_margin       RW      0x14   Winner over runner-up, 1/16 per LSB
   ACQ_CFG     7:0    acq_edge_frac    RW      0xC0   Leading-edge level, 1/256 of the peak, below 171 illegal
   INT_CFG     7:0    int_ratio        RW      0x20   Best over second, 1/16 per LSB
   CHEST_CFG   27:24  phase_run        RW      0x4    Run count that moves or drops the pilot phase, 0 illegal
   CHEST_CFG   20     interp_force     RW      0x0    1 uses interp_set, 0 follows the measured extent
   CHEST_CFG   17:16  interp_set       RW      0x0    Frequency interpolator coefficient set
   CHEST_CFG   10:0   pilot_seed       RW      0x0    Pilot PRBS seed, loaded by firmware, 0 illegal
   OUTER_CFG   11:8   sync_confirm     RW      0x3    Confirmed sync bytes to gain sync
   OUTER_CFG   4:0    ber_window_log2  RW      0x14   BER window, 2^n compared bits
   ED_SEED     14:0   ed_seed          RW      0x0    Descrambler seed, loaded by firmware, 0 illegal
   TPS_SYNC    15:0   tps_sync_word    RW      0x0    TPS sync word, its inverse also matches, 0 illegal
   TPS_CFG     22:16  frame_num_pos    RW      0x17   First of the two frame-number bits, s1 to s66
   TPS_CFG     11:8   frame_miss       RW      0x2    Frames with no sync word match to lose frame sync, 0 illegal
   TPS_CFG     3:0    frame_confirm    RW      0x2    Frames with a sync word match to gain frame sync, 0 illegal
   OUTER_SYNC  11:8   sync_other       RW      0x3    Confirmations of another phase that move sync to it while it is held, 0 illegal
   OUTER_SYNC  7:0    sync_hold        RW      0x80   Packets with no sync byte at the kept phase that lose sync, 4 per LSB, 0 illegal
   ==========  =====  ===============  ======  =====  ================================================================================

.. table:: Timeout registers

   ===========  ====  =======  ======  =======  ===============================================
   Register     Bits  Field    Access  Reset    Meaning
   ===========  ====  =======  ======  =======  ===============================================
   TICK_CLOCKS  19:0  clocks   RW      0x16800  Clocks per tick in AGC and CP search, 0 illegal
   TO_AGC       15:0  symbols  RW      0xC8     Ticks, 0 illegal
   TO_CP        15:0  symbols  RW      0xC8     Ticks, 0 illegal
   TO_INT       15:0  symbols  RW      0xC8     Symbols, 0 illegal
   TO_LOOP      15:0  symbols  RW      0xC8     Symbols, 0 illegal
   TO_FILL      15:0  symbols  RW      0xC8     Symbols, 0 illegal
   TO_SYNC      15:0  symbols  RW      0x100    Symbols, 0 illegal
   ===========  ====  =======  ======  =======  ===============================================

.. table:: Status and counter registers

   ===============  =====  ================  ======  =====  ==========================================
   Register         Bits   Field             Access  Reset  Meaning
   ===============  =====  ================  ======  =====  ==========================================
   FE_STATUS        31     agc_lock          RO      0x0    Tuner AGC locked, set after four windows
                                                            in a row within agc_lock_band and cleared
                                                            by any window outside it, also while the
                                                            gains are held
   FE_STATUS        27:16  agc_gain          RO      0x800  Present tuner gain word
   FE_STATUS        11:0   adc_power         RO      0x0    ADC power, 1/16 dB below full scale
   FE_CLIP_COUNT    31:0   count             RO      0x0    Clipped ADC samples
   ACQ_STATUS       20:16  int_offset        RO      0x0    Integer offset, spacings, two's complement
   ACQ_STATUS       13     int_fail          RO      0x0    Integer search ratio test failed
   ACQ_STATUS       12     int_done          RO      0x0    Integer search done
   ACQ_STATUS       9:8    guard             RO      0x0    Detected guard
   ACQ_STATUS       4      mode              RO      0x0    Detected mode
   ACQ_STATUS       0      found             RO      0x0    Timing, mode and guard decided
   FFT_OVERRUN      31:0   count             RO      0x0    Symbols dropped at the FFT input
   CHEST_STATUS     2      est_valid         RO      0x0    Pilot history full
   CHEST_STATUS     1      pilot_phase_fail  RO      0x0    Running pilot phase check disagreed
   CHEST_STATUS     0      pilot_phase_ok    RO      0x0    Scattered-pilot phase decided
   SDM_ERASED       31:0   count             RO      0x0    Symbols with the wrong data-cell count
   BER_ERRORS       31:0   count             RO      0x0    Channel bit errors in the last window
   BER_BITS         31:0   count             RO      0x0    Compared bits in the last window
   OUTER_STATUS     0      sync              RO      0x0    Sync byte search locked
   PACKET_COUNT     31:0   count             RO      0x0    Packets decoded
   CORRECTED_BYTES  31:0   count             RO      0x0    Bytes corrected
   CORRECTED_BITS   31:0   count             RO      0x0    Bits corrected
   UNCORRECTABLE    31:0   count             RO      0x0    Uncorrectable packets
   DROP_COUNT       31:0   count             RO      0x0    Packets dropped at the full FIFO
   GAIN_CHANGES     31:16  tuner             RO      0x0    Tuner word changes, saturating
   GAIN_CHANGES     15:0   in_band           RO      0x0    In-band gain steps, saturating
   ===============  =====  ================  ======  =====  ==========================================

.. table:: TPS and frame registers

   ==========  ====  ===============  ======  =====  =======================================================
   Register    Bits  Field            Access  Reset  Meaning
   ==========  ====  ===============  ======  =====  =======================================================
   TPS_STATUS  8     phase_mismatch   RO      0x0    Frame position disagrees with the scattered-pilot phase
   TPS_STATUS  5:4   frame_number     RO      0x0    Frame number of the last latched frame
   TPS_STATUS  1     superframe_sync  RO      0x0    Frame numbers follow each other
   TPS_STATUS  0     frame_sync       RO      0x0    TPS frame sync
   TPS_BITS0   31:0  bits             RO      0x0    Bit i holds s(i+1) of the last latched frame
   TPS_BITS1   31:0  bits             RO      0x0    Bit i holds s(i+33) of the last latched frame
   TPS_BITS2   2:0   bits             RO      0x0    Bit i holds s(i+65) of the last latched frame
   TPS_FRAMES  31:0  count            RO      0x0    Frames latched
   ==========  ====  ===============  ======  =====  =======================================================

.. table:: Tracking loop registers

   ===========  =====  ===========  ======  =====  =======================================================================================
   Register     Bits   Field        Access  Reset  Meaning
   ===========  =====  ===========  ======  =====  =======================================================================================
   CAR_GAIN     31:28  trk_kr       RW      0xA    Ramp gain when locked, 2^-n, 15 turns it off
   CAR_GAIN     27:24  trk_ki       RW      0x6    Integral gain when locked, 2^-n, 15 turns it off
   CAR_GAIN     19:16  trk_kp       RW      0x4    Proportional gain when locked, 2^-n, 15 turns it off
   CAR_GAIN     15:12  acq_kr       RW      0x5    Ramp gain before lock, 2^-n, 15 turns it off
   CAR_GAIN     11:8   acq_ki       RW      0x2    Integral gain before lock, 2^-n, 15 turns it off
   CAR_GAIN     3:0    acq_kp       RW      0x2    Proportional gain before lock, 2^-n, 15 turns it off
   CAR_LOCK     23:16  count        RW      0x18   Symbols under the threshold to lock, 0 illegal
   CAR_LOCK     15:0   threshold    RW      0x400  Filtered error magnitude for lock
   CAR_ERROR    31:0   error        RO      0x0    Last loop error, two's complement
   CAR_INTEG    31:0   integ        RO      0x0    Integrator, two's complement
   SAM_GAIN     31:28  trk_kr       RW      0xF    Ramp gain when locked, 2^-n, 15 turns it off
   SAM_GAIN     27:24  trk_ki       RW      0x4    Integral gain when locked, 2^-n, 15 turns it off
   SAM_GAIN     19:16  trk_kp       RW      0x3    Proportional gain when locked, 2^-n, 15 turns it off
   SAM_GAIN     15:12  acq_kr       RW      0xF    Ramp gain before lock, 2^-n, 15 turns it off
   SAM_GAIN     11:8   acq_ki       RW      0x2    Integral gain before lock, 2^-n, 15 turns it off
   SAM_GAIN     3:0    acq_kp       RW      0x2    Proportional gain before lock, 2^-n, 15 turns it off
   SAM_LOCK     23:16  count        RW      0x8    Symbols under the threshold to lock, 0 illegal
   SAM_LOCK     15:0   threshold    RW      0x200  Filtered error magnitude for lock
   SAM_ERROR    31:0   error        RO      0x0    Last loop error, two's complement
   SAM_INTEG    31:0   integ        RO      0x0    Integrator, two's complement
   TIM_GAIN     31:28  trk_kr       RW      0xF    Ramp gain when locked, 2^-n, 15 turns it off
   TIM_GAIN     27:24  trk_ki       RW      0xF    Integral gain when locked, 2^-n, 15 turns it off
   TIM_GAIN     19:16  trk_kp       RW      0x2    Proportional gain when locked, 2^-n, 0 illegal, 15 turns it off
   TIM_GAIN     15:12  acq_kr       RW      0xF    Ramp gain before lock, 2^-n, 15 turns it off
   TIM_GAIN     11:8   acq_ki       RW      0xF    Integral gain before lock, 2^-n, 15 turns it off
   TIM_GAIN     3:0    acq_kp       RW      0x1    Proportional gain before lock, 2^-n, 0 illegal, 15 turns it off
   TIM_LOCK     23:16  count        RW      0x8    Profiles under the threshold to lock, 0 illegal
   TIM_LOCK     15:0   threshold    RW      0x10   Filtered error magnitude for lock
   TIM_ERROR    31:0   error        RO      0x0    Last loop error, two's complement
   TIM_INTEG    31:0   integ        RO      0x0    Integrator, two's complement
   TIM_CFG      15:12  hold         RW      0x8    Profiles an extent edge is held after its path was last seen, 0 turns the hold off
   TIM_CFG      11:8   max_step     RW      0x4    Largest window move per profile, samples, 0 illegal
   TIM_CFG      7:0    level        RW      0x10   Extent level, 1/256 of the peak tap power
   LOOP_STATUS  28:16  win_shift    RO      0x0    Accumulated window shift W, modulo Nu
   LOOP_STATUS  3      tim_fit      RO      0x0    Every tap above the hold level of the latest profile lies inside the guard span
   LOOP_STATUS  2      tim_lock     RO      0x0    Timing loop locked
   LOOP_STATUS  1      sam_lock     RO      0x0    Sampling loop locked
   LOOP_STATUS  0      car_lock     RO      0x0    Carrier loop locked
   EXTENT       31     valid        RO      0x0    A profile has been measured
   EXTENT       28:16  span         RO      0x0    Extent, samples
   EXTENT       13:0   centre       RO      0x0    Middle of the extent in the window frame, samples, two's complement
   NCO_WORD     31:0   word         RO      0x0    Carrier spacings, 16 fraction bits, sign-extended
   SFO_WORD     31:0   word         RO      0x0    Rate trim, 2^-24 per LSB, sign-extended
   INTERP_THR0  28:16  thr1         RW      0x40   Extent above which set 2 or higher is used, samples
   INTERP_THR0  12:0   thr0         RW      0x20   Extent above which set 1 or higher is used, samples
   INTERP_THR1  12:0   thr2         RW      0x100  Extent above which set 3 is used, samples
   CAR_DET      11:8   acc_log2     RW      0x0    Leak of the accumulated pilot products when locked, 2^-n, 0 takes each symbol alone
   CAR_DET      3:0    window_log2  RW      0x4    Locked detector filter, 2^-n, 4 to 8
   SAM_DET      11:8   acc_log2     RW      0x0    Leak of the accumulated half-band products when locked, 2^-n, 0 takes each symbol alone
   SAM_DET      3:0    window_log2  RW      0x4    Locked detector filter, 2^-n, 4 to 8
   DOPPLER      31     valid        RO      0x0    The coherence sums have filled
   DOPPLER      15:0   spread       RO      0x0    Doppler frequency times the symbol duration, 2^-16, saturating
   DOPPLER_CFG  3:0    avg_log2     RW      0x8    Average of the pilot coherence sums, 2^n symbols
   TIM_ANCHOR   23:16  read_margin  RW      0x10   Lead in mean delay that moves the anchor to another reading, samples at the 2K scale
   TIM_ANCHOR   11:8   read_log2    RW      0x5    Centroid reading over 2^n symbols, 0 turns the reading check off, 9 to 15 illegal
   TIM_ANCHOR   7:0    forget       RW      0x40   Profiles the earliest path must be absent before the anchor moves later, 0 illegal
   TIM_READING  31     valid        RO      0x0    A centroid has been gathered
   TIM_READING  23:16  moves        RO      0x0    Anchor moves made by the reading check, saturating
   TIM_READING  13:0   centroid     RO      0x0    Centroid of the correlator metric in the window frame, samples, two's complement
   ===========  =====  ===========  ======  =====  =======================================================================================

.. table:: Measurement registers

   ===========  =====  =============  ======  ======  ==========================================================================
   Register     Bits   Field          Access  Reset   Meaning
   ===========  =====  =============  ======  ======  ==========================================================================
   MER_CFG      16     decision_corr  RW      0x1     1 removes the decision bias of the raw MER before the correction registers
   MER_CFG      11:8   carrier_log2   RW      0x4     Per-carrier MER over 2^n symbols, 11 to 15 illegal
   MER_CFG      3:0    avg_log2       RW      0x2     Averaged MER over 2^n symbols, 9 to 15 illegal
   MEAS_CMD     1      capture_start  WO      0x0     Write 1 to capture the next symbol
   MEAS_CMD     0      carrier_arm    WO      0x0     Write 1 to start a per-carrier MER measurement
   MER_CORR0    31:16  qam16          RW      0x0     16-QAM correction, 1/256 dB, two's complement
   MER_CORR0    15:0   qpsk           RW      0x0     QPSK correction, 1/256 dB, two's complement
   MER_CORR1    15:0   qam64          RW      0x0     64-QAM correction, 1/256 dB, two's complement
   MER_SYMBOL   31     valid          RO      0x0     A symbol has been measured
   MER_SYMBOL   15:0   db             RO      0x0     MER, 1/256 dB
   MER_AVERAGE  31     valid          RO      0x0     An average is complete
   MER_AVERAGE  15:0   db             RO      0x0     MER, 1/256 dB
   MER_SIGNAL   31:0   sum            RO      0x0     Signal sum of the last symbol, scale in the datasheet
   MER_ERROR    31:0   sum            RO      0x0     Error sum of the last symbol, same scale
   NOISE_VAR    31:0   var            RO      0x0     Mean error power per data cell, scale in the datasheet
   MEAS_STATUS  2      capture_busy   RO      0x0     Capture armed or filling
   MEAS_STATUS  1      carrier_done   RO      0x0     Per-carrier MER result held
   MEAS_STATUS  0      carrier_busy   RO      0x0     Per-carrier MER accumulating
   EST_NOISE0   31:16  scale          RW      0x8000  NOISE_VAR factor for set 0, 2^-15 per LSB
   EST_NOISE0   15:0   db             RW      0x0     MER correction for set 0, 1/256 dB, two's complement
   EST_NOISE1   31:16  scale          RW      0x8000  NOISE_VAR factor for set 1, 2^-15 per LSB
   EST_NOISE1   15:0   db             RW      0x0     MER correction for set 1, 1/256 dB, two's complement
   CAPTURE_CFG  28:16  start          RW      0x0     First carrier, or first tap of the impulse response
   CAPTURE_CFG  15:8   stride         RW      0x1     Carrier or tap step, 0 illegal
   CAPTURE_CFG  1:0    kind           RW      0x0     0 equalized data cells, 1 channel estimates, 2 impulse response, 3 illegal
   EST_NOISE2   31:16  scale          RW      0x8000  NOISE_VAR factor for set 2, 2^-15 per LSB
   EST_NOISE2   15:0   db             RW      0x0     MER correction for set 2, 1/256 dB, two's complement
   EST_NOISE3   31:16  scale          RW      0x8000  NOISE_VAR factor for set 3, 2^-15 per LSB
   EST_NOISE3   15:0   db             RW      0x0     MER correction for set 3, 1/256 dB, two's complement
   IR_DROPS     31:0   count          RO      0x0     Requests that found the impulse-response memory busy
   ===========  =====  =============  ======  ======  ==========================================================================

.. table:: Statistics registers

   ==================  ====  =======  ======  =====  ========================================
   Register            Bits  Field    Access  Reset  Meaning
   ==================  ====  =======  ======  =====  ========================================
   STAT_CFG            15:0  symbols  RW      0x44   Window length, symbols, 0 illegal
   STAT_BER_ERRORS     31:0  count    RO      0x0    Channel bit errors in the last window
   STAT_BER_BITS       31:0  count    RO      0x0    Compared bits in the last window
   STAT_RS_BYTES       31:0  count    RO      0x0    Corrected bytes in the last window
   STAT_RS_BITS        31:0  count    RO      0x0    Corrected bits in the last window
   STAT_UNCORRECTABLE  31:0  count    RO      0x0    Uncorrectable packets in the last window
   STAT_PACKETS        31:0  count    RO      0x0    Packets in the last window
   STAT_DROPS          31:0  count    RO      0x0    Dropped packets in the last window
   ==================  ====  =======  ======  =====  ========================================

Status fields show the present state of the units, and their reset column
gives the value that the units report after ``i_rst_n``. The counters count
from their last reset or flush and wrap from 0xFFFFFFFF to 0.

4.2 Access types
----------------

The access types are defined below.

.. table:: Access types

   ======  ===============================================================================
   Access  Behaviour
   ======  ===============================================================================
   RW      Read and write. Reads return the last value written.
   RO      Read only. Writes are ignored.
   W1C     Reads return the status. Writing 1 clears the bit, writing 0 has no effect.
   WO      Write only and self-clearing. Writing 1 starts an action, reads return 0.
   ======  ===============================================================================

4.3 Illegal values
------------------

A write that would leave one of the values below in its field answers PSLVERR
and changes no bit of the register, and no action of the same write (such as
a retune) takes place. An ``acq_edge_frac`` of 170 or less lets an echo at the
guard length alias in the channel profile at guard 1/4 (acquisition unit
datasheet, section 3.3). A timing loop proportional shift of 0 puts the loop
pole on the unit circle (tracking unit datasheet, section 7.1).

.. table:: Illegal field values

   ================================================  =============  ===============
   Register                                          Field          Illegal
   ================================================  =============  ===============
   TX_CFG                                            constellation  3
   TX_CFG                                            rate           5 to 7
   CHEST_CFG                                         pilot_seed     0
   ED_SEED                                           ed_seed        0
   TPS_SYNC                                          tps_sync_word  0
   ACQ_CFG                                           acq_edge_frac  0 to 170
   TICK_CLOCKS                                       clocks         0
   TPS_CFG                                           frame_confirm  0
   TPS_CFG                                           frame_miss     0
   TPS_CFG                                           frame_num_pos  0, 67 to 127
   TO_AGC, TO_CP, TO_INT, TO_LOOP, TO_FILL, TO_SYNC  symbols        0
   CAR_LOCK, SAM_LOCK, TIM_LOCK                      count          0
   TIM_GAIN                                          acq_kp         0
   TIM_GAIN                                          trk_kp         0
   TIM_CFG                                           max_step       0
   CAR_DET, SAM_DET                                  window_log2    0 to 3, 9 to 15
   TIM_ANCHOR                                        forget         0
   TIM_ANCHOR                                        read_log2      9 to 15
   CHEST_CFG                                         phase_run      0
   OUTER_SYNC                                        sync_other     0
   OUTER_SYNC                                        sync_hold      0
   MER_CFG                                           carrier_log2   11 to 15
   MER_CFG                                           avg_log2       9 to 15
   CAPTURE_CFG                                       stride         0
   CAPTURE_CFG                                       kind           3
   STAT_CFG                                          symbols        0
   ================================================  =============  ===============

4.4 Field notes
---------------

The configuration fields drive the units directly, each as the unit input of
the same name. Firmware loads every field before it sets
``CTRL.acq_enable``, the seeds and the TPS sync word included. The reset
values are a usable starting point for 2K, guard 1/4, 8 MHz, QPSK at rate
1/2. For 16-QAM and 64-QAM firmware sets ``TIM_CFG.level`` to 2, so that
echoes down to about 21 dB below the peak enter the estimate.
The seeds and ``tps_sync_word`` reset to 0, a value no write may set, so the
block holds no seed of its own and firmware must load them. The reset value of
``bb_target`` (0x157, a complex RMS of 2,744) gives a unit data cell an RMS of
4096 at the FFT output.

``TX_CFG.mode``, ``guard``, ``bandwidth`` and ``auto_mode`` are read by
acquisition when it starts, and the front end follows ``bandwidth`` at once.
Firmware therefore changes them only together with a retune (write them, then
write ``CTRL.retune``). ``constellation`` and ``rate`` are stamped on each
symbol when its FFT window starts, so a change applies to whole symbols only.
A write without a retune applies from the next FFT window start, whichever
transmitted symbol that is.
When ``auto_mode`` is 1, mode and guard come from the correlator and
``TX_CFG.mode`` and ``guard`` are not used.

``CTRL.soft_reset`` is a level. The datapath stays flushed while it is 1 and
the lock state machine stays in IDLE. ``CTRL.retune`` flushes the datapath
once and restarts acquisition from the correlator. ``CTRL.acq_enable`` lets
the lock state machine leave IDLE. Clearing it returns the machine to IDLE
with one flush.

``TICK_CLOCKS`` sets the timeout tick used while no FFT window runs (AGC
settling and cyclic-prefix search). Its reset value, 92,160 cycles, is one 2K
symbol with guard 1/4 in an 8 MHz channel. The other timeouts count FFT
windows.

``OUTER_SYNC`` sets how long the outer decoder holds sync without sync
bytes (outer decoder datasheet, section 3.3). ``sync_hold`` counts misses in
a row at the kept position, 4 packets per LSB. Its reset value of 0x80 (512
packets) covers about 26 symbols in 8K 64-QAM rate 7/8 (19.46 packets a
symbol), twice the transient of about 12 symbols after a path is switched on
inside the guard, and more symbols in every other mode. ``sync_other`` counts
confirmations of another phase and sets how quickly a slip of the bit
stream without a restart mark is found, at most 28 packets at the reset
values. ``OUTER_CFG.sync_confirm`` reaches the outer decoder as
``sync_confirm``.

``BER_ERRORS`` and ``BER_BITS`` hold the figures of the last completed window
and change together when a window ends, which also raises ``ber_done``.
If firmware lowers ``ber_window_log2`` below the bits already compared, the
window ends at the next compared bit, and ``BER_BITS`` holds the bits compared.

The ``*_GAIN`` and ``*_LOCK`` registers of each tracking loop reach the
tracking unit as one ``loop_cfg_t`` (``car_cfg``, ``sam_cfg``, ``tim_cfg``),
with ``threshold`` as ``lock_thr`` and ``count`` as ``lock_count``.
``TPS_CFG.frame_confirm``, ``frame_miss`` and ``frame_num_pos`` reach the TPS
decoder as ``tps_confirm``, ``tps_miss`` and ``tps_frame_num_pos``, and
``CAPTURE_CFG.start`` reaches the equalizer as ``capture_start_carrier``.
``LOCK_CFG`` is read by the lock state machine only (section 8).
``LOCK_CFG.loop_wait`` resets to 7, so that LOOP waits for all three loop
lock detectors and LOCKED is left when any of them falls. The lock invariant
(section 8.6) covers only the loops that ``loop_wait`` selects. With
``LOCK_CFG.need_frame`` 1, SYNC waits for TPS frame sync, which the TPS
decoder gains only after ``frame_confirm`` frames of 68 symbols with a sync
word match. ``TO_SYNC`` must therefore stay above (``frame_confirm`` + 1) × 68
symbols to avoid a restart by timeout. Its reset value of 256 meets this at
the reset ``frame_confirm`` of 2 (204 symbols), and firmware that raises
``frame_confirm`` must raise ``TO_SYNC`` with it.

``EST_NOISE0`` to ``EST_NOISE3`` hold the estimate noise correction of the
interpolator coefficient sets 0 to 3. Each readout takes the register of the
set that estimated its symbol, or for the per-carrier MER the set of the
measurement's first symbol. ``db`` is added to ``MER_SYMBOL``,
``MER_AVERAGE`` and every per-carrier MER, and ``scale`` multiplies
``NOISE_VAR``. Firmware computes both from the coefficients of the set and the
programmed mode, by the rule of the equalizer datasheet (section 6.8), and
writes them whenever it writes the set. The reset values (``db`` 0, ``scale``
0x8000) leave the readouts uncorrected.

``GAIN_HOLD`` sets the bands within which the front end holds its gains once
the lock state machine has passed FILL (front-end datasheet). Inside
``bb_band`` (with ``bb_hyst`` of hysteresis) neither gain moves. A level
outside it moves the in-band gain in one step between FFT windows, and a level
outside ``tuner_band`` also moves the tuner word. ``GAIN_CHANGES`` counts the
in-band steps and tuner word changes made after FILL, so on a static channel
both stay 0 for the whole locked period. After FILL means in SYNC or LOCKED.
Both counts saturate, return to 0 only on ``i_rst_n`` and keep their value
through a flush.

``CAR_DET`` and ``SAM_DET`` set the tracking error accumulation and the
locked detector filter of the carrier and sampling loops. ``acc_log2`` a
gives the leak 2^-a of the complex sums of pilot products from which the
locked error is taken, and ``window_log2`` m gives the locked detector filter
f ← f + (e − f)·2^-m. Firmware programs both, with the thresholds of
``CAR_LOCK`` and ``SAM_LOCK``, from the Doppler class that it chooses from
``DOPPLER`` (section 8.7). ``DOPPLER.spread`` is the Doppler frequency f_D
times the symbol duration Ts = (Nu + Ng)/f_bb in units of 2^-16, so the bound
1/(2·Ds·Ts) of the scattered pilots reads 8192. It is measured from the
continual pilots over the average set by ``DOPPLER_CFG`` (tracking unit
datasheet).

A length in ``DOPPLER_CFG`` or ``TIM_ANCHOR.read_log2`` set to or below the
passes or symbols already gathered ends the block at the next pass or symbol.

``TIM_ANCHOR.forget`` is the number of profiles for which the earliest held
path must be absent before the read range of the impulse-response profile may
move later than that path (tracking unit datasheet). A fade shorter than that
never moves it.

``CHEST_CFG.phase_run`` is the run count of disagreeing symbols at which the
channel estimator moves or drops its scattered-pilot phase (channel estimator
datasheet, section 4.2). A disagreeing symbol counts 1, or 2 when its winner
continues the run's new phase with a metric of at least 3/2 of the held
phase's. A run that continues one new phase throughout moves the phase in
place, and any other run drops it and raises ``pilot_phase_fail``. The TPS
decoder applies the same number to ``phase_mismatch`` while frame sync holds
(TPS datasheet, section 4.4). The reset value of 4 holds the phase through
the two disagreeing symbols that a 0 dB echo at Nu/4 switched on or off can
cause. A symbol missing from the ADC stream is moved in place four or five
symbols later, and until then the descriptors carry the held phase, so a
larger value keeps wrong cells longer. A write takes effect at the next
symbol.

``TIM_ANCHOR.read_log2`` sets the length of the reading check to 2^n symbols.
Over that many symbols the acquisition correlator gathers its centroid and
tracking gathers the held taps of its profiles, and the anchor then moves to
the reading of the period whose power-weighted mean delay lies nearest the
centroid (tracking unit datasheet). A value of 0 turns the check off, and 9
to 15 are illegal. The check is on at reset over 2^5 symbols, so that a
static echo that acquisition leaves ahead of the guard is read right without
firmware. ``TIM_ANCHOR.read_margin`` is the lead in mean delay by
which another reading must be nearer the centroid than the anchored one
before the anchor moves, in samples in 2K and in units of 4 samples in 8K.
``TIM_READING`` reports the last centroid in the window frame, in samples,
whether one has arrived, and the number of anchor moves made by the check,
which saturates at 255 and is cleared by a flush.

``IR_DROPS`` counts the impulse-response requests of the channel estimator
whose first beat found the impulse-response memory of the FFT busy. Such a
request is dropped whole, and the tracking unit keeps its last profile.

A write of 1 to ``MEAS_CMD.carrier_arm`` or ``MEAS_CMD.capture_start`` in
cycle W gives a one-cycle pulse on the equalizer's ``i_carrier_arm`` or
``i_capture_start`` in W+1. Both bits may be written together, and a write of
0 has no effect.

The statistics window spans ``STAT_CFG.symbols`` FFT windows, counted at the
start of each FFT window whatever the lock state. When the window ends, the
seven ``STAT_*`` count registers latch in the same cycle, each with the growth
of its source counter over the window, and ``stat_done`` is raised. Firmware
that reads the seven registers after ``stat_done`` and before the next window
ends therefore reads one consistent window. The sources are listed below.

.. table:: Statistics sources

   ==================  ============================================================================
   Register            Source
   ==================  ============================================================================
   STAT_BER_ERRORS     Channel bit errors found by the re-encoder, on every compared bit
   STAT_BER_BITS       Bits compared by the re-encoder
   STAT_RS_BYTES       Bytes corrected by the RS decoder (``CORRECTED_BYTES``)
   STAT_RS_BITS        Bits corrected by the RS decoder (``CORRECTED_BITS``)
   STAT_UNCORRECTABLE  Uncorrectable packets (``UNCORRECTABLE``)
   STAT_PACKETS        Packets decoded (``PACKET_COUNT``)
   STAT_DROPS          Packets dropped at the full packet FIFO (``DROP_COUNT``)
   ==================  ============================================================================

The window ends in the cycle E of its N-th FFT window start, where N is the
value of ``STAT_CFG.symbols`` in E. The counts take the source counters as
seen in E, the ``STAT_*`` registers and ``IRQ_RAW.stat_done`` change in E+1,
and the next window counts FFT window starts from E+1. If firmware sets
``symbols`` to or below the count already reached, the window ends at the next
FFT window start. An event is counted in the window in which its counter
changes, so the decoder latency moves the last packets of one window's
symbols into the next window.

A flush discards the window in progress. No FFT window start is counted
during the flush and the 4 cycles after it, and the next window starts after
them. The ``STAT_*`` registers keep the last completed window until the next
one ends, and read 0 after ``i_rst_n``.

5. Configuration tables
=======================

5.1 Common rules
----------------

A table entry occupies the low bits of its word, as given in the address map.
The upper bits are ignored on a write and read 0. Entries are not checked, so
no value of an entry answers PSLVERR. A table may be written at any time,
including while a unit reads it (section 9). The block does not use an entry
beyond the table length, and those word offsets answer PSLVERR.

The position lists are in flops and read 0 after ``i_rst_n``. The bank tables
are RAMs. ``i_rst_n`` and flushes leave their contents unchanged, and after
power-up they hold unknown values until firmware writes them. Firmware loads
every table that the programmed mode and constellation use before it sets
``CTRL.acq_enable``.

5.2 Position lists
------------------

Each position list holds carrier indices (0 to 6816) in ascending order,
entry 0 first. The continual-pilot lists have 45 entries (2K) and 177 (8K).
The TPS lists have 17 (2K) and 68 (8K). Every symbol must then hold exactly
1512 (2K) or 6048 (8K) data cells, so continual pilots fall 12, 11, 11 and 11
(2K) or 45, 44, 44 and 44 (8K) times on carriers k ≡ 0, 3, 6 and 9 modulo 12,
and no TPS carrier is a multiple of 3. A list that breaks these rules is not
detected. Symbols then carry the wrong data-cell count, which the demapper
erases and counts in ``SDM_ERASED``.

5.3 Bit permutations and symbol interleaver
-------------------------------------------

Bit permutation entry j = c·v + i (cell c of the 126-cell block, bit i of a
cell word of v bits) holds n, the position within the block of the coded bit
that the transmitter placed there, from 0 to 126·v − 1. One table per
constellation covers the demultiplexing and the bit interleaving together.

Cell words map onto the constellation with the Gray mapping of the reference
chapter (OFDM for Digital Broadcasting Applications, section 3.2.1, Figure
3.3b): y0, y2 and y4 on the real axis and y1, y3 and y5 on the imaginary
axis, y0 most significant, bit 1 on the positive side.

Symbol interleaver entry q holds H(q), from 0 to 1511 (2K) or 6047 (8K). Even
symbols are written at q and read at H(q), odd symbols the other way round, so
the table must be a permutation.

5.4 Interpolator coefficients
-----------------------------

The interpolator coefficient table holds the frequency interpolator's
coefficient sets. Its entry layout and the number of words that each set uses
are given in the channel estimator's datasheet (section 5, Coefficient
table). ``CHEST_CFG.interp_set`` selects the set in use. The estimate noise
correction of each set is not held in the table but in the registers
``EST_NOISE0`` to ``EST_NOISE3`` (section 4.4), which firmware writes
together with the set.

6. Interrupts
=============

Each interrupt source sets its bit of ``IRQ_RAW`` on each event, whether or
not it is enabled. The bit stays set until firmware writes 1 to the same bit
of ``IRQ_STATUS``. ``IRQ_STATUS`` reads ``IRQ_RAW`` AND ``IRQ_ENABLE``, and a
write of 1 to one of its bits clears that bit of ``IRQ_RAW`` whether or not it
is enabled. ``o_irq`` is high while ``IRQ_STATUS`` is not 0.

The sources are listed below.

.. table:: Interrupt sources

   ===  ============  =============================================================================
   Bit  Source        Event
   ===  ============  =============================================================================
   0    lock_gained   o_lock rises (section 8.4)
   1    lock_lost     o_lock falls, for any reason (section 8.4)
   2    fifo_drop     A packet is dropped at the full packet FIFO
   3    ber_done      A pre-Viterbi BER window completes
   4    tps_frame     The TPS decoder latches the bits of a frame (``frame_pulse``)
   5    capture_done  The capture buffer is filled (``capture_pulse``)
   6    mer_done      A per-carrier MER result is ready (``carrier_pulse``)
   7    stat_done     A statistics window completes and the ``STAT_*`` registers latch
   ===  ============  =============================================================================

An event sets its bit in the same cycle as the change it reports (for the
lock bits, the cycle in which ``o_lock`` changes), and ``o_irq`` follows in
that cycle when the bit is enabled. A unit's one-cycle event pulse in cycle E
(``drop_pulse``, ``ber_done``, ``frame_pulse``, ``capture_pulse``,
``carrier_pulse``) sets its bit from E+1. ``stat_done`` is set in the cycle in
which the ``STAT_*`` registers change. A write to ``IRQ_STATUS`` or
``IRQ_ENABLE`` in cycle W acts on ``o_irq`` from W+1.

7. Reset and flush
==================

7.1 Reset
---------

``i_rst_n`` is sampled on the rising edge of ``i_clk``. From the first edge
at which it is low, every register holds its reset value, the position lists
hold 0, and every unit is in its reset state. Bytes and packets held in the
block are lost. While ``i_rst_n`` is low no port accepts a transfer.
``o_pready`` and ``o_ts_tvalid`` are low in every cycle in which ``i_rst_n``
is low, the cycle before the first edge included, and ADC samples are
discarded in those cycles. A transfer that a master started before or
while ``i_rst_n`` was low, and holds through the reset, completes after the
reset as a new transfer.

An APB setup cycle in the first cycle after ``i_rst_n`` rises is accepted, and
so is an ADC sample in that cycle. ``o_ts_tvalid`` stays low after a reset
until the first packet is ready.

7.2 Flush
---------

A flush clears the state of every datapath unit but leaves registers and
tables alone. It happens on a retune, on each acquisition restart (section
8.3), when ``CTRL.acq_enable`` is cleared, and for as long as
``CTRL.soft_reset`` is 1. A flush caused by a write in cycle W starts in W+1.
A retune or restart flush lasts one cycle. A soft reset flush lasts from W+1
to W2 inclusive, where W2 is the completing cycle of the write that clears
``soft_reset``.

While a packet is on the AXI4-Stream, the packet completes. Whole packets in
the packet FIFO are kept and delivered in order after the flush, before any
packet decoded after it. A packet that was only partly written into the FIFO
is discarded. Symbols in flight inside the datapath are discarded.

7.3 State after reset and flush
-------------------------------

The effect of each reset on each port and register is given below.

.. table:: Reset and flush

   ============================  ==================================  ==============================================
   Port or register              While i_rst_n is low                Flush (retune, restart, soft reset)
   ============================  ==================================  ==============================================
   i_adc_valid, i_adc_data       Samples discarded                   Samples discarded while the flush lasts
   o_agc_gain                    0x800 (AGC_INIT reset)              Restart, soft reset, acq_enable cleared:
                                                                     returns to AGC_INIT.agc_gain_init within 4
                                                                     cycles of the first flush cycle, with an
                                                                     o_agc_update pulse if it changes. Retune
                                                                     and mode change: kept, the AGC runs on
   o_agc_update                  0                                   As above
   o_pready, o_prdata,           0                                   Not affected, APB works during a flush
   o_pslverr
   o_irq                         0                                   Follows IRQ_STATUS, lock_lost is set if the
                                                                     flush left LOCKED
   o_lock                        0                                   0 from the first flush cycle
   o_ts_tvalid                   0                                   Started packet completes, whole packets in
                                                                     the FIFO are delivered
   o_ts_tdata, o_ts_tlast,       0                                   As above
   o_ts_tuser
   Configuration registers       Reset values                        Kept
   CTRL                          Reset value                         Kept, retune reads 0
   LOCK_STATE                    IDLE                                CP_SEARCH (retune, mode change), AGC
                                                                     (other restarts) or IDLE (soft reset,
                                                                     acq_enable cleared) from the first flush cycle
   RESTART_COUNT                 0                                   Kept, counts one per restart
   IRQ_RAW, IRQ_STATUS,          0                                   Kept, lock_lost may be set
   IRQ_ENABLE
   STAT_* count registers        0                                   Kept, the window in progress is discarded
   Status and counter registers  Reset values of section 4.1         Return to their reset values, except
                                                                     FE_STATUS.agc_gain, which follows o_agc_gain
   Position lists                0                                   Kept
   Bank tables                   Unchanged                           Unchanged
   ============================  ==================================  ==============================================

8. Lock state machine
=====================

8.1 States
----------

Acquisition passes through the states below after ``CTRL.acq_enable`` is
set. ``LOCK_STATE.state`` shows the present state.

.. table:: Lock states

   =====  ==========  ==========================================================================
   Value  State       Step
   =====  ==========  ==========================================================================
   0      IDLE        Acquisition disabled, or soft reset held
   1      AGC         Tuner AGC settling
   2      CP_SEARCH   Cyclic-prefix correlator finds mode, guard, timing and fractional offset
   3      INT_SEARCH  Integer carrier offset search on the continual pilots
   4      LOOP        Loop convergence and scattered-pilot phase
   5      FILL        Channel estimate history fill
   6      SYNC        Outer decoder sync
   7      LOCKED      Locked, o_lock high
   =====  ==========  ==========================================================================

8.2 Transitions
---------------

The conditions are taken from the status of the units, with the field names of
the status registers (section 4.1). The derived conditions below are used.

.. table:: Derived lock conditions

   ============  ===================================================================================
   Condition     Definition
   ============  ===================================================================================
   loops         Every loop lock detector selected by ``LOCK_CFG.loop_wait`` is locked: bit 0
                 selects ``car_lock``, bit 1 ``sam_lock`` and bit 2 ``tim_lock``. With
                 ``loop_wait`` 0 the condition always holds.
   offsets       As loops, over bits 0 and 1 of ``loop_wait`` alone (``car_lock`` and
                 ``sam_lock``)
   fit           ``loop_wait`` bit 2 is 0 or ``tim_fit`` is 1
   phase         ``pilot_phase_ok`` is 1, ``pilot_phase_fail`` is 0, and ``phase_mismatch`` is 0
                 or ``frame_sync`` is 0. Both ``pilot_phase_fail`` and ``phase_mismatch`` rise
                 only at the end of a run of ``CHEST_CFG.phase_run`` disagreeing symbols
   frame         ``LOCK_CFG.need_frame`` is 0 or ``frame_sync`` is 1
   output        The outer decoder delivers: ``sync`` is 1 and the first packet after the present
                 outer lock has left the decoder (outer decoder datasheet, section 9)
   settled       The tracking unit reports no re-acquisition of its carrier and sampling loops
                 after a move of the reading check (tracking unit datasheet, section 7.9)
   ============  ===================================================================================

The timing loop's own detector (``tim_lock``) is waited for in LOOP only.
From FILL on, the window is judged by ``tim_fit``, which holds while every
tap of the latest profile at or above the extent level lies inside the guard
span of the window that produced the profile (tracking unit datasheet,
section 7.2). A fall of ``tim_lock`` or of ``tim_fit`` alone therefore
causes no relock, so neither the channel estimator nor the outer decoder
restarts. The timing loop is then already moving the window, and a relock
would discard packets of a multiplex that the outer code can still correct.
``tim_fit`` acts on ``o_lock`` alone (section 8.4).

The settled condition keeps the state in SYNC while the loops re-acquire,
because the symbols of that time, and the channel estimates built on them,
still hold the residual that the wrong reading left. It never moves the state
out of LOCKED.

A frame position that disagrees with the scattered-pilot phase while TPS frame
sync is held (``phase_mismatch``) means that the pilot phase decision was
wrong, so it counts as a loss of the pilot phase. Without frame sync the flag
is ignored, because the frame position is then unknown. If the mismatch
persists, LOOP times out and acquisition restarts. Packets of the symbols
decided under the wrong phase may be flagged, and none is delivered wrong.

.. table:: State transitions

   ==========  ============================================  ==========  ============================================
   From        Condition                                     To          Action
   ==========  ============================================  ==========  ============================================
   IDLE        acq_enable is 1 and soft_reset is 0           AGC
   AGC         agc_lock                                      CP_SEARCH   Correlator starts
   CP_SEARCH   found                                         INT_SEARCH  Integer search starts
   INT_SEARCH  int_fail                                      AGC         Restart (flush)
   INT_SEARCH  int_done and not int_fail                     LOOP
   LOOP        loops and phase                               FILL
   FILL        not offsets or not phase                      LOOP        Relock, no flush
   FILL        est_valid                                     SYNC
   SYNC        not offsets or not phase                      LOOP        Relock, no flush
   SYNC        not est_valid                                 FILL        Relock, no flush
   SYNC        output and frame and settled                  LOCKED
   LOCKED      not offsets or not phase                      LOOP        Relock, no flush
   LOCKED      not est_valid                                 FILL        Relock, no flush
   LOCKED      not output or not frame                       SYNC        Relock, no flush
   ==========  ============================================  ==========  ============================================

SYNC therefore lasts through the outer sync search, the Forney fill, the wait
for a group start and the decoding of the first codeword. Because the output
condition is set by a packet that leaves the decoder, packets flow from the
cycle in which LOCKED is entered. The outer decoder keeps ``sync`` at 1 while
it flywheels through missed sync bytes at its kept phase (outer decoder
datasheet), so the output condition holds and the state stays in LOCKED
through a flywheel. Only a loss of outer sync returns it to SYNC.

Where several rows of one state hold, the first listed wins. Loss of
``agc_lock`` or ``found`` after their step has passed has no effect. A status
change seen in cycle E moves the state at the end of E, so ``o_lock`` falls in
E+1 when a selected carrier or sampling lock detector falls in E, and it
moves in E+1 when ``tim_fit`` changes in E. ``LOCK_CFG`` acts from the
cycle after the write, and a change of ``loop_wait`` or ``need_frame`` in
LOCKED is judged like a status change.

8.3 Restarts, retune and timeouts
---------------------------------

A restart flushes the datapath, adds one to ``RESTART_COUNT`` and enters AGC.
It also returns the tuner AGC to ``AGC_INIT.agc_gain_init``, so acquisition
waits in AGC for the AGC to lock and then starts the correlator again. A
retune and a mode change in auto mode flush the datapath and restart from the
correlator instead. They enter CP_SEARCH and leave the AGC running on from
its present gain, and the correlator starts in the first cycle after the
flush. A soft reset and clearing ``acq_enable`` return the AGC to its initial
gain as a restart does.

An event decided in cycle E (a CTRL write completing in E, a status change
seen in E, or a tick in E) changes the state at the end of E, so the new
state, ``o_lock`` and the flush are seen from E+1. The causes below are
checked every cycle, highest priority first, ahead of the transitions of
section 8.2.

.. table:: Control events

   ========  ===================================================  =====================================
   Priority  Event                                                Result
   ========  ===================================================  =====================================
   1         i_rst_n low                                          IDLE, everything reset
   2         CTRL.soft_reset is 1                                 IDLE, flush held
   3         CTRL.acq_enable is 0 in a state other than IDLE      IDLE, one flush
   4         CTRL.retune written 1                                CP_SEARCH, one flush (not counted)
   5         mode_change with auto_mode 1, in INT_SEARCH to       CP_SEARCH, one flush, counted in
             LOCKED                                               ``RESTART_COUNT``
   6         Transitions of section 8.2
   7         Timeout of the present step                          Restart
   ========  ===================================================  =====================================

A retune with ``acq_enable`` 0 flushes the datapath and stays in IDLE. A
retune written in IDLE together with ``acq_enable`` 1 flushes the datapath
and enters AGC, as enabling alone does.

Each of the steps AGC to SYNC has a timeout register (``TO_AGC`` to
``TO_SYNC``) and the machine keeps one tick count. Each tick in a step adds
one to the count, and the step times out on the tick that brings the count
to N or above, where N is the present step's register value at that tick. In
AGC and CP_SEARCH the k-th tick falls in cycle k·T of the step, where T is
``TICK_CLOCKS`` and the first cycle of the step is cycle 1. From INT_SEARCH on
a tick is the start of each FFT window. LOCKED and IDLE have no ticks.

The count returns to 0 on every flush and every change of state, except
during a relock. A relock begins with a transition of section 8.2 from FILL,
SYNC or LOCKED to an earlier step and ends when LOCKED is entered or a flush
takes place. Every entry of LOOP, FILL or SYNC while it lasts keeps the
count. A relock that begins in SYNC or LOCKED starts from 0 at the
transition that begins it, so the step it enters counts its own timeout
afresh from the dropout. After a loss of lock the count is therefore 0 when
``o_lock`` falls, and from then on it counts every FFT window until LOCKED
is regained or a restart. A relock that begins in FILL goes on from the
ticks already counted in FILL. A relock is only begun from a step that was
not already relocking, so a later return to an earlier step keeps the count
of the relock in progress. A state that keeps moving between the tracking
steps therefore restarts on the timeout of whichever step it is in, at the
latest once the largest of ``TO_LOOP``, ``TO_FILL`` and ``TO_SYNC`` windows
have passed since the relock began. Because the count is
compared with the present step's register, a step entered with a count
already at or above its own timeout times out on its first tick, as it does
when firmware lowers a timeout below the count already reached.

While a flush lasts and for 4 cycles after it, the machine takes no
transition on unit status (priority 5 and 6), so that no decision rests on
status from before the flush. Control events and timeouts act as usual in
those cycles.

``tim_fit`` has no timeout of its own, because LOCKED has no ticks and FILL
and SYNC time out on their own registers whatever the fit. A channel whose
paths stay outside the guard span holds the state in LOCKED with ``o_lock``
low for as long as the outer decoder keeps sync. Firmware sees it as
``LOCK_STATE.state`` 7 with ``LOCK_STATE.lock`` 0 and ``LOOP_STATUS.tim_fit``
0. Intersymbol interference strong enough to break the outer code drops
outer sync, which moves LOCKED to SYNC, and ``TO_SYNC`` then restarts
acquisition unless the output condition returns first.

8.4 Lock output
---------------

``o_lock`` is a register. It is set at the end of cycle E when the state
after E is LOCKED and the fit condition (section 8.2) holds in E, and it is
cleared at the end of every other cycle. It therefore falls in the cycle in
which the state leaves LOCKED, whether by relock, restart, retune, soft reset
or clearing ``acq_enable``. In LOCKED it falls in E+1 when ``tim_fit`` falls
in E with ``loop_wait`` bit 2 set, which happens on the profile that first
shows a path outside the guard span, and it rises in E+1 when a later profile
fits again. LOCKED may be entered with the fit lost, and ``o_lock`` then
rises with the first fitting profile. The settled condition acts only on the
entry into LOCKED, so a re-acquisition that begins in LOCKED leaves ``o_lock``
to the fit. ``LOCK_STATE.lock`` copies ``o_lock``.

The fit of a window is known only once its profile has been made. The
channel estimator sends the pilot grid of every second window to the FFT as
an impulse-response request, and the FFT transforms a request after the next
window has completed (FFT datasheet, section 6.4). The taps of the profile of
window R come from the time-interpolated pilots of the symbols up to R and
are placed in the frame of R (channel estimator datasheet, section 4.7), so
a static path shows where window R sees it. ``tim_fit`` is set from the last
tap of the profile. The steps below follow for the request of window R, in
clocks after the last of the Nu beats of window R + 1. They do not depend on
the guard, the bandwidth or the window rate.

.. table:: Fit timing, clocks after the last beat of window R + 1

   =========================================  ========  ========
   Event                                      2K        8K
   =========================================  ========  ========
   Last tap of the profile of window R        10,912    49,340
   ``tim_fit`` changes                        10,922    49,350
   ``o_lock`` changes                         10,923    49,351
   =========================================  ========  ========

``o_lock`` falls by these steps on the first profile that shows a path
outside the guard span at or above the extent level. For the rise, let F be
the first window in which every path lies inside the guard span (delays 0 to
Ng in the window frame) after one in which a path did not. In LOCKED, with
``loop_wait`` bit 2 set and every other condition of section 8.2 held,
``o_lock`` rises on the profile of F when F carries a request, and otherwise
on the profile of F + 1. This holds while every path stays inside the guard
span from F on and the tracking unit takes the profile (tracking unit
datasheet, section 7.2). ``o_lock`` therefore rises at most L clocks after
the last beat of window F + 2, where L is 10,923 in 2K and 49,351 in 8K.
Counted from the last sample of F, the bound is

   2·(Nu + Ng) + m samples plus L clocks,

where m is the window move made at the end of F or of F + 1, in samples and
positive when the window moves later. Moves follow profiles, so at most one
of the two window ends carries one, of at most ``TIM_CFG.max_step`` samples
or, for a jump, Ng/2.

After a jump m is 0 and F carries no request. The profile that calls for the
jump comes from a request window R, and the jump acts from window R + 3
(tracking unit datasheet, section 7.1), so F is R + 3. The request of R + 2
is made in a window before the jump and still shows the path outside, and
the next one is that of R + 4. ``o_lock`` therefore rises exactly
2·(Nu + Ng) samples plus L clocks after the last sample of F. In 2K guard
1/4 at 8 MHz, with 36 clocks a sample, that is 195,243 clocks (2.12 symbol
periods), and in 8K guard 1/4 it is 786,631 clocks (2.13 symbol periods).

The interrupts follow ``o_lock`` and not the state. ``lock_gained`` is set in
the cycle in which ``o_lock`` rises and ``lock_lost`` in the cycle in which it
falls. A relock or restart that begins while ``o_lock`` is already low raises
no ``lock_lost``, and a fall and a rise of the fit in LOCKED raise one of
each.

The first packet of a lock period is written into the packet FIFO before
``o_lock`` rises, so the stream runs at the packet rate of the multiplex,
each packet correct or flagged, for as long as ``o_lock`` is high. A packet
whose codeword was already complete in the decoder when ``o_lock`` fell can
still leave after the fall. While ``o_lock`` is low in LOCKED the stream goes
on, and packets hit by the intersymbol interference are corrected or
flagged.

8.5 Symbol sequence breaks
--------------------------

Every FFT window carries a sequence number. A symbol that does not follow
its predecessor in the received signal is marked as following a break (the
``seq_break`` descriptor field of the architecture description, section 3).
The mark travels with the symbol to the demapper, becomes the ``restart`` bit
of its first soft pair and of its first decoded bit, and reaches the outer
decoder. The marks are set in the places below.

.. table:: Sequence break marks

   ===================================  ===========================================================
   Cause                                Symbol marked
   ===================================  ===========================================================
   Reset or flush, which covers every   First window of the window generator and first symbol
   restart of acquisition, retune,      that the FFT hands over
   mode change and soft reset
   Timing from the correlator, which    First window after it, and the window it cuts short is
   re-phases the window                 discarded by the FFT
   Window dropped by the FFT (overrun)  Next symbol that the FFT hands over
   Sequence number not one above the    That symbol, at the FFT
   last handed over
   ===================================  ===========================================================

The correlator gives timing only once after each flush, so every re-phasing
of the window follows a flush. A relock (section 8.2) changes neither the
window phase nor the number of symbols, because window moves of the tracking
loop stay inside the period and a symbol that the equalizer or the demapper
cannot use is passed on as erased cells, never dropped. A relock is
therefore not marked.

The outer decoder drops sync at a marked bit and restarts its sync search,
its packet counter and its Forney fill count, because a gap shifts the byte
and group phase of the packet stream. The lock state machine then returns
from LOCKED to SYNC, and no packet assembled across the gap is delivered.
Without a mark the outer decoder holds sync through missed sync bytes (outer
decoder datasheet, section 3.3), so its ``sync`` and ``delivering`` status
stay 1 and the lock state machine stays in LOCKED while it flywheels.

8.6 Lock invariant
------------------

Lock is never reported while a residual frequency offset exceeds its
threshold. The residuals are taken against the words that the front end
applies, the nets ``nco_word`` and ``sfo_word`` of ``cdm_demod``. For a
received signal ε carrier spacings above its nominal frequency and an ADC
clock p ppm fast, the carrier residual is ε + w_nco·2^-16 spacings and the
sampling residual is p + w_sfo·2^-24·10^6 ppm. Each threshold is twice the
residual that the programmed lock threshold of the loop stands for (tracking
unit datasheet, section 7.2).

.. table:: Invariant thresholds

   ========  =======================================  ===================  ====================
   Residual  Threshold                                Reset, guard 1/4     Reset, guard 1/32
   ========  =======================================  ===================  ====================
   Carrier   2·thr·2^-16·Nu/(Nu + Ng) spacings        0.0250 spacings      0.0303 spacings
   Sampling  2·thr·2^-24·Nu/(Nu + Ng)·10^6 ppm        48.8 ppm             59.2 ppm
   ========  =======================================  ===================  ====================

In the table thr is ``CAR_LOCK.threshold`` or ``SAM_LOCK.threshold``.

While ``o_lock`` is high, neither residual stays above its threshold for
more than N consecutive symbol periods of Nu + Ng samples at the nominal
sample rate, where N depends on the loop's ``acc_log2`` a and
``window_log2`` m (section 4.4):

   N = n(m) + 2^a + 1,   n(m) = ⌈ln 3 / −ln(1 − 2^-m)⌉

n(m) is the number of updates after which the locked detector filter, started
at the opposite threshold, passes the lock threshold once the error sits at
twice it. The term 2^a allows for the lag of the accumulated sums and the
last period for the delay between a window and its loop error.

.. table:: Invariant period count

   ===  ======  ================
   m    n(m)    N at a = 0
   ===  ======  ================
   4    18      20
   5    35      37
   6    70      72
   7    141     143
   8    281     283
   ===  ======  ================

At the reset values (a = 0, m = 4) N is 20. A residual that is above its
threshold when ``o_lock`` rises therefore violates the invariant once it has
lasted N periods. The invariant covers
a loop only while its bit of ``LOCK_CFG.loop_wait`` is set. For a loop that
a write of ``loop_wait`` brings under the invariant, or whose threshold or
settings a write of its ``*_LOCK`` or ``*_DET`` register changes, the N
periods of the new settings count from the later of that write and the rise
of the residual. The timing
residual is not part of it. The position of the window against the
channel's paths is covered instead by the fit condition. With
``loop_wait`` bit 2 set, ``o_lock`` is high only while the latest profile
fits the guard span (section 8.4). The fit only lowers ``o_lock``, so it
never breaks the frequency invariant.

Path Doppler and phase noise are not frequency offsets of the signal, because
a Doppler spread is centred on the carrier and a Wiener phase has no mean
frequency. The residuals are therefore taken against the nominal frequency
of the channel, and a carrier loop that follows the channel phase leaves a
residual that the invariant counts. The tracking gains and the locked
detector filter keep the loop on the mean frequency (tracking unit
datasheet, section 7.6). At the reset settings lock holds through tuner phase
noise of up to 2 Hz Lorentzian linewidth at 30 dB C/N. Above it the carrier
loop follows a phase wander whose frequency can pass the lock threshold, and
``o_lock`` can fall for a few symbols without a restart.

8.7 Lock settings by Doppler class
----------------------------------

Firmware sets the carrier and sampling lock detectors from the Doppler class
of the channel. The class is chosen from ``DOPPLER.spread`` (section 4.4),
which reads f_D·Ts·2^16 and therefore gives the same class for the same
Doppler relative to the pilot bound in every mode and guard. The settings of
each class are listed below. Fields not listed keep their reset values, and
the first class is the reset state of the registers.

.. table:: Settings by Doppler class

   ==========================  ================  ================  ================
   Setting                     Fixed             Moderate          High
   ==========================  ================  ================  ================
   DOPPLER.spread to enter     below 576         576 to 2047       2048 and above
   DOPPLER.spread to leave     576 and above     below 432, or     below 1536
                                                 2048 and above
   CAR_LOCK.threshold          1024              1536              2048
   CAR_LOCK.count              24                24                24
   CAR_DET.acc_log2            0                 3                 3
   CAR_DET.window_log2         4                 6                 7
   CAR_GAIN.trk_kp             4                 6                 6
   CAR_GAIN.trk_ki             6                 8                 8
   CAR_GAIN.trk_kr             10                15                15
   SAM_LOCK.threshold          512               512               512
   SAM_LOCK.count              8                 8                 8
   SAM_DET.acc_log2            0                 0                 0
   SAM_DET.window_log2         4                 4                 4
   CAR_GAIN word               0xA6045202        0xF8065202        0xF8065202
   CAR_LOCK word               0x00180400        0x00180600        0x00180800
   CAR_DET word                0x00000004        0x00000306        0x00000307
   SAM_LOCK word               0x00080200        0x00080200        0x00080200
   SAM_DET word                0x00000004        0x00000004        0x00000004
   Invariant N, carrier        20                79                150
   Invariant N, sampling       20                20                20
   Doppler held, spread        up to 551         up to 3303        up to 3303
   Doppler held, 2K guard 1/4  up to 30 Hz       up to 180 Hz      up to 180 Hz
   Doppler held, 8K guard 1/4  up to 7.5 Hz      up to 45 Hz       up to 45 Hz
   ==========================  ================  ================  ================

The registers reset to the fixed class, which firmware keeps for fixed
reception. Firmware that follows the readout writes the moderate class with
the rest of the set-up, because the first reading comes only after 2^8
passes at the reset ``DOPPLER_CFG.avg_log2`` (about symbol 280 after a
retune), long after first lock, and the fixed class holds only up to 30 Hz
in 2K guard 1/4. On a static channel the moderate class then stays in use,
with its wider threshold, until the first reading selects the fixed class.
Each time ``DOPPLER.valid`` is set and
``spread`` has a new value, firmware compares the reading with the leave
range of the present class. A reading inside it selects the class whose
enter range holds the reading, and firmware then writes ``CAR_GAIN``,
``CAR_DET`` and ``CAR_LOCK`` in that order. The gap between the enter and
leave ranges keeps a channel near a bound from switching class on every
reading. Firmware may change the class while ``o_lock`` is high, and the
invariant counts from each write as section 8.6 states. A flush, retune or
restart leaves the registers as they are, so a receiver that moves to
another channel keeps its class until the next reading.

With ``acc_log2`` above 0 a loop reaches its tracking set through settling
updates, and its lock bit sets only after them (tracking unit datasheet,
section 7.8). LOOP therefore waits 2^(a+1) symbols longer for the carrier
lock in the moderate and high classes, 16 symbols at a = 3, and the
transitions of section 8.2 are otherwise unchanged.

The invariant of section 8.6 takes N from the programmed ``acc_log2`` and
``window_log2`` of each loop and its threshold from the programmed
``threshold``. The carrier threshold of the high class stands for a residual
of 0.025 spacings at guard 1/4, so the invariant allows 0.050 spacings. The
sampling error under Doppler stays far below its threshold in every class,
so the sampling rows keep their reset values.

The held Doppler is that of two equal Rayleigh paths 250 samples apart at
30 dB C/N in the loop model (``make doppler-model``). The model acquires
with the reset acquisition set, hands over as the tracking unit datasheet
(section 7.8) describes, and tracks over 24 channel draws of 700 symbols.
The results that set the table are below.

.. table:: Loop model results by class

   ========  ===========================  ==========  ==============  ===================
   Class     Channel (spread)             Lost        Worst filter    Step caught
   ========  ===========================  ==========  ==============  ===================
   Fixed     2K 30 Hz (551)               0 of 24     954 of 1024     --
   Fixed     2K 40 Hz, 8K 10 Hz (734)     4 of 24     1023 of 1024    --
   Moderate  2K 100 Hz (1835)             0 of 24     1051 of 1536    12 to 45 of 79
   Moderate  2K 180 Hz (3303)             0 of 24     1421 of 1536    --
   High      2K 100 Hz (1835)             0 of 24     869 of 2048     34 to 70 of 150
   High      2K 180 Hz (3303)             0 of 24     1290 of 2048    24 to 87 of 150
   High      8K 45 Hz (3303)              0 of 24     1516 of 2048    25 to 86 of 150
   ========  ===========================  ==========  ==============  ===================

Lost counts the draws whose lock fell after the first lock, and the worst
filter is the largest filtered carrier error while locked. A step is a
carrier step of twice the invariant threshold applied while locked, over 16
draws, and the column gives the symbols it took to clear lock against N.
In the fixed class at 734 the draws that lost lock kept the residual above
the invariant threshold for at most 10 symbols, inside N. The moderate class
holds the 0.4 bound only narrowly, so the high class is entered from 2048,
where the moderate class still has a margin of a quarter of its threshold.

9. Concurrent requests
======================

The outcome of requests that meet on one address or resource is given below.

.. table:: Concurrent requests

   ==============================================  =========================================================
   Case                                            Outcome
   ==============================================  =========================================================
   APB write to a table that a unit is reading     Allowed. The access waits for a free bank cycle (1 to 17
                                                   wait states per bank cycle). The unit sees the old entry
                                                   before the bank cycle and the new one after, never a mix.
                                                   Only symbols that read the changed entry are affected.
   APB write to a position list in use             Allowed with no wait state. Reads by units from W+1 see
                                                   the new entry.
   APB access while the lock state changes         A read of LOCK_STATE returns the state of the setup
                                                   cycle. A soft reset, disable or retune written in cycle
                                                   W takes priority over a transition in W, whose result
                                                   is then discarded.
   W1C in the same cycle as a new event            The new event wins and the bit stays set.
   Two events of one source in one cycle, or       The bit is set once. Events are not counted.
   an event on a bit already set
   Counter read in the same cycle as its           The read returns the value of the setup cycle. The
   increment                                       increment appears in the next read and is never lost.
   Packet arriving at a full packet FIFO           The whole packet is dropped, DROP_COUNT counts it and
                                                   fifo_drop is raised. Packets already in the FIFO are
                                                   not affected.
   Flush while a packet is on AXI4-Stream          The packet completes. Whole packets in the FIFO are
                                                   delivered after it.
   Retune while symbols are in flight              Symbols in flight are discarded. Packets that were whole
                                                   in the FIFO are delivered before the first packet decoded
                                                   after the retune, so no packet from before the retune is
                                                   delivered after a new one. The packet stream has a gap,
                                                   and the first new packet starts a new group.
   Retune or restart while soft reset is held      No effect beyond the held flush.
   Soft reset released                             The last flush cycle is W2, the completing cycle of the
                                                   clearing write. With acq_enable 1 the state is AGC from
                                                   W2+1.
   Timeout in the same cycle as a step exit or     The transition wins and no restart takes place.
   relock
   Write of acq_enable 0 and retune 1 together     One flush, IDLE.
   Write with soft_reset 1 and retune 1 together   Soft reset wins, the retune has no further effect.
   Illegal value written with retune 1             PSLVERR, nothing changes, no retune.
   STAT_* read in the cycle in which a             The read returns the value of the setup cycle. A read
   statistics window ends                          of the seven registers that spans a window end mixes
                                                   two windows, so firmware reads them after stat_done.
   Statistics window end during a flush            The window in progress is discarded and no stat_done
                                                   is raised.
   Loop lock detector falls in the cycle in        The soft reset, disable or retune wins. Otherwise the
   which a control write completes                 state returns to LOOP from the next cycle.
   ==============================================  =========================================================
