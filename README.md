# Chertsey-DEMOD

Chertsey-DEMOD is a DVB-T-class COFDM demodulator channel in SystemVerilog. It
takes 12-bit real IF samples at 256/7 MHz and is built to deliver 188-byte
transport packets on AXI4-Stream, with APB4 registers, in one clock domain at
2304/7 MHz (329.14 MHz). The top module is `cdm_demod`.

```
            +---------------------------- inner receiver ----------------------------+
 i_adc  --> | cdm_fe --> cdm_acq                                                      |
            |   |  ^       | timing, offsets                                          |
 o_agc  <-- |   |  |       v                                                          |
            |   +-----> cdm_trk --> cdm_fft --> cdm_trk --> cdm_chest --> cdm_eqm ----+--+
            |      NCO   window      2K/8K      rotator     time/freq     one-tap    |  |
            +-------------------------------------------------------------------------+  |
            +---------------------------- outer receiver ----------------------------+  |
 o_ts   <-- | cdm_outer <-- cdm_vit <-- cdm_sdm <-------------------------------------+--+
            | RS, Forney,   Viterbi     deinterleave, soft metrics, depuncture       |
            | FIFO                                                                   |
            +-------------------------------------------------------------------------+
 APB    <-> cdm_ctrl: registers, pilot position lists, table banks, lock state machine, IRQ
            cdm_tps: TPS cells from cdm_eqm, frame sync and bits to cdm_ctrl, frame reference
```

## Features

- Front end with DC removal, fs/4 mix, half-band decimation, 8-tap cubic Farrow
  resampler for 5, 6, 7 and 8 MHz with ±100 ppm trim, channel filter, in-band
  gain, NCO shifter and tuner AGC.
- Cyclic-prefix acquisition of mode, guard, coarse timing (leading edge of the
  plateau, searched circularly) and fractional offset, and an integer offset
  search over ±8 spacings in sub-bands.
- Memory-based 2K/8K radix-4/2 FFT with block floating point, double-buffered
  input, continual-pilot pre-pass and overrun handling.
- Tracking data path: window generator, accumulated common phase correction
  and a window ramp over the centred carrier index.
- Channel estimator with four-symbol scattered-pilot phase detection, linear
  time interpolation and a programmable frequency interpolator.
- One-tap equalizer with CSI, symbol and bit deinterleavers, recursive soft
  metrics, depuncturer for rates 1/2 to 7/8 and a 64-state Viterbi decoder
  with a re-encoder for the channel bit error count.
- TPS decoder with differential decisions soft-combined over the TPS
  carriers, programmable frame sync, superframe sync and the 67 bits of every
  frame latched for firmware.
- Outer decoder with sync search, Forney deinterleaver, RS(204,188),
  descrambler and a 16-packet FIFO that drops whole packets.
- APB4 control unit with register map, pilot position lists, configuration
  bus to the table banks in the units, lock state machine and interrupts. The
  register header for software is `include/cdm_regs.h`.

The chain delivers packets end to end in 2K. The tracking loops, the
impulse-response memory and MER measurement are not built, and
8K has been verified unit by unit only. See
[doc/known_issues.rst](doc/known_issues.rst).

## Build and test

```
make lint      # Verilator -Wall and slang on rtl/cdm_demod.f
make test      # reference-model self-check, unit and top-level tests
make elab      # no latch, loop, undriven or multiply driven net
make mutants   # one-line faults of dv/mutants/table.csv against their tests
make formal    # proofs under formal/
make coverage  # line, branch and cover-point coverage in Verilator (outside CI)
make ci        # lint, test, elab, mutants and formal, as CI runs them
make synth     # synthesis of the full design (outside CI)
make pnr       # layout of one unit, UNIT=cdm_vit for example (outside CI)
```

CI runs `bash .ci/run`, which installs the Python packages of
`dv/model/requirements.txt` into a private environment and calls `make ci`.
The team's simulator, synthesis, router and equivalence tools are described
in [tools/README.rst](tools/README.rst).

## Measured results

Each figure names the make target that measured it and the test inside it.
Targets are the specification's limits.

| Figure | Measured | Limit | Target (test) |
|---|---|---|---|
| 2K QPSK 1/2, guard 1/4, 8 MHz, noiseless, AWGN 10 dB and static echo: packets | 24 of 24 correct and in order, none flagged | every packet correct or flagged | `make test` (top_2k_qpsk, top_2k_qpsk_awgn, top_2k_qpsk_echo) |
| Same, lock reported at symbol | 31 (noiseless), 30 (AWGN, echo) | none set without offsets | `make test` (top_2k_qpsk, top_2k_qpsk_awgn, top_2k_qpsk_echo) |
| Hard and soft reset in mid-traffic, from a random start state | re-lock, packets correct | every packet correct or flagged | `make test` (top_2k_hard_reset, top_2k_soft_reset) |
| 2K at guards 1/8, 1/16, 1/32, 5, 6 and 7 MHz channels, 16-QAM 5/6 and 64-QAM 3/4 | 24 packets (48 for QAM) correct and in order, none flagged | every packet correct or flagged | `make test` (top_2k_guard_*, top_2k_5mhz, _6mhz, _7mhz, top_2k_16qam_5_6, top_2k_64qam_3_4) |
| Sink stalls overflowing the packet FIFO, QPSK 7/8 | 16 packets held per stall, 14 dropped whole and counted by DROP_COUNT, 72 delivered correct | whole packets dropped and counted | `make test` (top_2k_fifo_overflow) |
| 6 dB level step in mid-symbol while locked, both ways | lock held, every packet correct, o_agc_gain moved by +96 and −97 | every packet correct | `make test` (top_2k_agc_step) |
| FFT SQNR on fully loaded symbols | 71.3 dB (2K), 70.6 dB (8K) | at least 60 dB | `make test` (fft_symbols) |
| FFT transform, 8K and 2K | 28,766 and 6,226 clocks | 30,000 and 8,000 | `make test` (fft_symbols) |
| 8K guard 1/32 at ±100 ppm through front end, acquisition and window generator | no sample lost, 26 full windows per run, closest baseband spacing 32 clocks | no loss, 32 clocks | `make test` (inner_ppm) |
| Front-end noise, mix to channel filter | −69.0 dB | −60 dB | `make test` (fe_chain) |
| Half-band mirror, Farrow image | −80.2 dB, −71.8 dBc | −70 dB, −60 dBc | `make test` (fe_chain) |
| Channel filter flatness over ±(K/2+16) carriers | 0.021 dB | 0.05 dB | `make test` (fe_chain) |
| NCO spurious-free range | 113.4 dB | 80 dB | `make test` (fe_nco) |
| Coarse timing error, 2K, every guard and 0 dB echoes | at most 0.024 Nu | Nu/24 (0.042 Nu) | `make test` (acq_timing) |
| Channel estimate error, static echoes to 0.9 Ng | −69.3 dB (2K), −68.7 dB (8K) | −50 dB interpolation, −60 dB storage | `make test` (chest_echo) |
| Equalizer arithmetic | −81.8 dB | −60 dB | `make test` (eqm_arith) |
| Viterbi throughput | 4.000 clocks per trellis step | 4 clocks | `make test` (vit_stream) |
| RS(204,188) against reedsolo | 366 codewords, 0 mismatches | exact | `make test` (rs_decoder) |
| Line and branch coverage of the RTL, every test in Verilator | 98.7% lines, 97.7% branches | 90% | `make coverage` (outside CI) |
| Proofs (FIFO, packet FIFO, APB slave) | all proved unbounded | every property | `make formal` |
| Mutants | 15 killed, 14 proved equivalent, 1 waived of 30 | at most 2 waived | `make mutants` |
| Synthesis at 329.14 MHz, slow corner, ideal clocks | worst slack +30.3 ps, 233,978 cells | no negative slack | `make synth` |
| Layout of the Viterbi decoder and outer decoder | routed, 0 DRC, setup and hold met at both corners, equivalent to RTL | same | `make pnr UNIT=cdm_vit`, `make pnr UNIT=cdm_outer` |

The customer targets for implementation MER (45 dB), sensitivity and
acquisition time under offsets have not been measured yet, because the
measurement unit and the tracking loops are not built.

## Documents

The specification starts at [doc/interface.rst](doc/interface.rst) (ports,
registers, resets) and [doc/architecture.rst](doc/architecture.rst) (units,
streams, rates, memories, numeric budget). Each unit has a datasheet in
`doc/units/`. The design review, verification plan, formal proofs and known
issues are in `doc/`.
