# =============================================================================
# tx.py : floating-point OFDM transmitter, channel and ADC
# =============================================================================

import json
import os
from dataclasses import dataclass

import numpy as np
import reedsolo
from scipy import signal

from .common import (ASK_NORM, BITS_PER_CELL, BLOCK_CELLS, CODEWORD_BYTES,
                     FORNEY_BRANCHES, FORNEY_DEPTH, K, NMAX, NU, PACKET_BYTES,
                     PACKETS_PER_GROUP, PILOT_BOOST, PUNCTURE, SYMBOLS_PER_FRAME,
                     SYNC_BYTE, SYNC_BYTE_INVERTED, adc_over_baseband,
                     bytes_to_bits, dispersal_sequence, guard_samples,
                     parse_bandwidth, parse_constellation, parse_guard,
                     parse_mode, parse_rate, payload_bytes, pilot_prbs)
from .tables import cell_types, load_tables

RS_CODEC = reedsolo.RSCodec(16, nsize=255, fcr=0, prim=0x11D, generator=2, c_exp=8)

# The transmitted stream starts after this many interleaver output bytes, so the
# all-zero fill of the Forney interleaver never reaches the air and a coherent
# peak cannot clip the ADC.
PREROLL_BYTES = (FORNEY_BRANCHES - 1) * FORNEY_DEPTH * FORNEY_BRANCHES


# -----------------------------------------------------------------------------
# Configuration
# -----------------------------------------------------------------------------
@dataclass
class TxConfig:
    mode: str = "2k"
    guard: str = "1/4"
    bandwidth: int = 8
    constellation: str = "qpsk"
    rate: str = "1/2"
    tables_dir: str = ""
    payload_seed: int = 1
    pilot_seed: int = None
    dispersal_seed: int = None
    tps_sync: int = None
    tps_first_frame: int = 0

    def __post_init__(self):
        self.mode = parse_mode(self.mode)
        self.guard = parse_guard(self.guard)
        self.bandwidth = parse_bandwidth(self.bandwidth)
        self.constellation = parse_constellation(self.constellation)
        self.rate = parse_rate(self.rate)
        self.tables = load_tables(self.tables_dir)
        if self.pilot_seed is None:
            self.pilot_seed = self.tables.pilot_seed
        if self.dispersal_seed is None:
            self.dispersal_seed = self.tables.dispersal_seed
        if self.tps_sync is None:
            self.tps_sync = self.tables.tps_sync

    @property
    def nu(self):
        return NU[self.mode]

    @property
    def ng(self):
        return guard_samples(self.mode, self.guard)

    @property
    def bits_per_cell(self):
        return BITS_PER_CELL[self.constellation]

    @property
    def coded_bits_per_symbol(self):
        return NMAX[self.mode] * self.bits_per_cell

    @property
    def info_bits_per_symbol(self):
        x_row, y_row = PUNCTURE[self.rate]
        period = len(x_row)
        sent = sum(x_row) + sum(y_row)
        return self.coded_bits_per_symbol * period // sent

    def sidecar(self):
        return {
            "mode": self.mode, "guard": self.guard, "bandwidth": self.bandwidth,
            "constellation": self.constellation, "rate": self.rate,
            "tables_dir": self.tables_dir, "payload_seed": self.payload_seed,
            "pilot_seed": self.pilot_seed, "dispersal_seed": self.dispersal_seed,
            "tps_sync": self.tps_sync, "tps_first_frame": self.tps_first_frame,
        }


# -----------------------------------------------------------------------------
# Transport packets and outer coding
# -----------------------------------------------------------------------------
def make_packets(count, payload_seed, first_sequence=0):
    payload = payload_bytes(payload_seed, count * (PACKET_BYTES - 5))
    packets = np.empty((count, PACKET_BYTES), dtype=np.uint8)
    packets[:, 0] = SYNC_BYTE
    for index in range(count):
        sequence = first_sequence + index
        packets[index, 1:5] = [(sequence >> shift) & 0xFF for shift in (24, 16, 8, 0)]
        packets[index, 5:] = payload[index * (PACKET_BYTES - 5):(index + 1) * (PACKET_BYTES - 5)]
    return packets


def energy_dispersal(packets, seed):
    mask = dispersal_sequence(seed).reshape(PACKETS_PER_GROUP, PACKET_BYTES)
    out = packets.copy()
    for index in range(len(packets)):
        out[index] ^= mask[index % PACKETS_PER_GROUP]
        out[index, 0] = SYNC_BYTE_INVERTED if index % PACKETS_PER_GROUP == 0 else SYNC_BYTE
    return out


def rs_encode(packet):
    return np.frombuffer(bytes(RS_CODEC.encode(bytes(bytearray(packet)))), dtype=np.uint8).copy()


def forney_interleave(stream):
    # Branch j delays by j * M bytes, and branch 0 takes every sync byte.
    stream = np.asarray(stream, dtype=np.uint8)
    out = np.zeros_like(stream)
    for branch in range(FORNEY_BRANCHES):
        delay = branch * FORNEY_DEPTH * FORNEY_BRANCHES
        positions = np.arange(branch, stream.size, FORNEY_BRANCHES)
        targets = positions + delay
        keep = targets < stream.size
        out[targets[keep]] = stream[positions[keep]]
    return out


# -----------------------------------------------------------------------------
# Inner coding
# -----------------------------------------------------------------------------
def conv_encode(bits):
    # G1 = 171 and G2 = 133 octal, the octal MSB taps the newest bit
    bits = np.asarray(bits, dtype=np.uint8)
    padded = np.concatenate([np.zeros(6, dtype=np.uint8), bits])

    def tap(delay):
        return padded[6 - delay:6 - delay + bits.size]

    x = tap(0) ^ tap(1) ^ tap(2) ^ tap(3) ^ tap(6)
    y = tap(0) ^ tap(2) ^ tap(3) ^ tap(5) ^ tap(6)
    return x, y


def puncture(x, y, rate):
    x_row, y_row = PUNCTURE[rate]
    period = len(x_row)
    steps = x.size // period * period
    pattern = []
    for step in range(period):
        if x_row[step]:
            pattern.append((0, step))
        if y_row[step]:
            pattern.append((1, step))
    streams = (x[:steps].reshape(-1, period), y[:steps].reshape(-1, period))
    columns = [streams[row][:, step] for row, step in pattern]
    return np.stack(columns, axis=1).reshape(-1)


# -----------------------------------------------------------------------------
# Inner interleaving and mapping
# -----------------------------------------------------------------------------
def bit_interleave(bits, perm, width):
    blocks = bits.reshape(-1, BLOCK_CELLS * width)
    return blocks[:, perm].reshape(-1, width)


def symbol_interleave(words, hq, symbol):
    out = np.empty_like(words)
    if symbol % 2 == 0:
        out[hq] = words
    else:
        out[:] = words[hq]
    return out


def gray_level(bits):
    # bits[..., 0] is the MSB
    count = bits.shape[-1]
    index = np.zeros(bits.shape[:-1], dtype=np.int64)
    running = np.zeros(bits.shape[:-1], dtype=np.int64)
    for position in range(count):
        running = running ^ bits[..., position].astype(np.int64)
        index = (index << 1) | running
    return 2 * index - ((1 << count) - 1)


def map_cells(words, constellation):
    words = np.asarray(words)
    real = gray_level(words[:, 0::2])
    imag = gray_level(words[:, 1::2])
    return (real + 1j * imag) / np.sqrt(ASK_NORM[constellation])


# -----------------------------------------------------------------------------
# TPS
# -----------------------------------------------------------------------------
def tps_parity(bits, generator):
    # Shift-register parity of s1 to s53
    register = 0
    for bit in bits[1:54]:
        feedback = ((register >> 13) & 1) ^ int(bit)
        register = (register << 1) & 0x3FFF
        if feedback:
            register ^= generator & 0x3FFF
    return register


def tps_syndrome(bits, generator):
    # Remainder of s1 to s67 divided by the generator, 0 for a codeword
    remainder = 0
    for bit in bits[1:68]:
        remainder = (remainder << 1) | int(bit)
        if remainder >> 14:
            remainder ^= generator
    return remainder


def tps_field(bits, layout, name):
    first, width, _ = layout["fields"][name]
    value = 0
    for bit in bits[first:first + width]:
        value = (value << 1) | int(bit)
    return value


def tps_bits(config, frame):
    # Frame f carries frame number f + tps_first_frame in the team layout
    layout = config.tables.tps_layout
    number = frame + config.tps_first_frame
    bits = np.zeros(68, dtype=np.uint8)

    def put(name, value):
        first, width, _ = layout["fields"][name]
        bits[first:first + width] = [(value >> (width - 1 - i)) & 1 for i in range(width)]

    for name, (_, _, value) in layout["fields"].items():
        put(name, value)
    put("sync", config.tps_sync if number % 2 == 0 else (~config.tps_sync) & 0xFFFF)
    put("mode", 0 if config.mode == "2k" else 1)
    put("guard", ("1/32", "1/16", "1/8", "1/4").index(config.guard))
    put("constellation", ("qpsk", "16qam", "64qam").index(config.constellation))
    put("rate", ("1/2", "2/3", "3/4", "5/6", "7/8").index(config.rate))
    put("frame_number", number % 4)
    put("parity", tps_parity(bits, layout["generator"]))
    return bits


# -----------------------------------------------------------------------------
# Frame assembly
# -----------------------------------------------------------------------------
def pilot_reference(config):
    prbs = pilot_prbs(config.pilot_seed, K[config.mode])
    return prbs, PILOT_BOOST * (1.0 - 2.0 * prbs)


def build_cells(config, symbols, first_packet=0):
    mode = config.mode
    width = config.bits_per_cell
    tables = config.tables

    # Outer coding
    info_bits = symbols * config.info_bits_per_symbol
    codewords = -(-(info_bits // 8 + PREROLL_BYTES) // CODEWORD_BYTES) + 1
    groups = -(-codewords // PACKETS_PER_GROUP)
    packets = make_packets(groups * PACKETS_PER_GROUP, config.payload_seed, first_packet)
    scrambled = energy_dispersal(packets, config.dispersal_seed)
    coded = np.concatenate([rs_encode(p) for p in scrambled])
    interleaved = forney_interleave(coded)

    # Inner coding
    bits = bytes_to_bits(interleaved[PREROLL_BYTES:])[:info_bits]
    x, y = conv_encode(bits)
    serial = puncture(x, y, config.rate)[:symbols * config.coded_bits_per_symbol]
    words = bit_interleave(serial, tables.perm[config.constellation], width)
    words = words.reshape(symbols, NMAX[mode], width)

    # Cells
    prbs, reference = pilot_reference(config)
    cp = tables.cp[mode]
    tps = tables.tps[mode]
    cells = np.zeros((symbols, K[mode]), dtype=np.complex128)
    types = np.zeros((symbols, K[mode]), dtype=np.int8)
    tps_sign = 1.0 - 2.0 * prbs[tps]
    frame_bits = None
    for symbol in range(symbols):
        index = symbol % SYMBOLS_PER_FRAME
        if index == 0:
            frame_bits = tps_bits(config, symbol // SYMBOLS_PER_FRAME)
            differential = 0
        else:
            differential ^= int(frame_bits[index])
        kinds = cell_types(mode, index, cp, tps)
        data_carriers = np.flatnonzero(kinds == 0)
        ordered = symbol_interleave(words[symbol], tables.hq[mode], index)
        cells[symbol, data_carriers] = map_cells(ordered, config.constellation)
        pilots = (kinds == 1) | (kinds == 2)
        cells[symbol, pilots] = reference[pilots]
        cells[symbol, tps] = tps_sign * (1.0 - 2.0 * differential)
        types[symbol] = kinds

    return {
        "cells": cells, "types": types, "packets": packets, "bits": bits,
        "serial": serial, "frame_bits": frame_bits,
    }


# -----------------------------------------------------------------------------
# OFDM modulation
# -----------------------------------------------------------------------------
def carrier_bins(mode):
    return (np.arange(K[mode]) - (K[mode] - 1) // 2) % NU[mode]


def ofdm_modulate(cells, mode, guard):
    nu = NU[mode]
    ng = guard_samples(mode, guard)
    spectrum = np.zeros((cells.shape[0], nu), dtype=np.complex128)
    spectrum[:, carrier_bins(mode)] = cells
    useful = np.fft.ifft(spectrum, axis=1) * np.sqrt(nu)
    return np.concatenate([useful[:, nu - ng:], useful], axis=1).reshape(-1)


# -----------------------------------------------------------------------------
# Channel
# -----------------------------------------------------------------------------
def stretch(baseband, ppm, half=16):
    # Receiver samples at n (1 + ppm 1e-6) of the transmitted timeline, a
    # sampling clock that runs slow by ppm
    times = np.arange(int(baseband.size / (1.0 + ppm * 1e-6)) - half) * (1.0 + ppm * 1e-6)
    base = np.floor(times).astype(np.int64)
    taps = base[:, None] + np.arange(-half + 1, half + 1)[None, :]
    distance = times[:, None] - taps
    shape = np.sqrt(np.clip(1.0 - (distance / half) ** 2, 0.0, None))
    kernel = np.sinc(distance) * np.i0(8.0 * shape) / np.i0(8.0)
    values = baseband[np.clip(taps, 0, baseband.size - 1)] * ((taps >= 0) & (taps < baseband.size))
    return np.sum(values * kernel, axis=1)


def apply_channel(baseband, rng, cn_db=None, echoes=(), carrier_offset=0.0, nu=2048,
                  cell_power=1.0, drift=0.0, sampling_ppm=0.0):
    out = np.array(baseband, dtype=np.complex128)

    # Static echoes, (delay in samples, complex gain)
    if echoes:
        total = out.copy()
        for delay, gain in echoes:
            shifted = np.zeros_like(out)
            shifted[delay:] = out[:out.size - delay]
            total += gain * shifted
        out = total

    # Carrier offset in carrier spacings, drift in spacings per sample
    if carrier_offset or drift:
        n = np.arange(out.size, dtype=np.float64)
        out *= np.exp(2j * np.pi * (carrier_offset * n + 0.5 * drift * n * n) / nu)

    if sampling_ppm:
        out = stretch(out, sampling_ppm)

    # AWGN against the mean cell power on each FFT bin
    if cn_db is not None:
        variance = cell_power / 10.0 ** (cn_db / 10.0)
        out += np.sqrt(variance / 2.0) * (rng.standard_normal(out.size)
                                          + 1j * rng.standard_normal(out.size))
    return out


# -----------------------------------------------------------------------------
# Real IF and ADC
# -----------------------------------------------------------------------------
def resampling_filter(up, down, beta=10.0, half_length=48):
    # Pass to 0.42 of the baseband rate and stop from 0.58. resample_poly adds the gain of up.
    taps = 2 * half_length * max(up, down) + 1
    cutoff = 0.5 / max(up, down)
    return signal.firwin(taps, cutoff, window=("kaiser", beta), fs=1.0)


def baseband_to_if(baseband, bandwidth, adc_rms=400.0, dc_offset=0.0, bits=12):
    ratio = adc_over_baseband(bandwidth)
    up, down = ratio.numerator, ratio.denominator
    fir = resampling_filter(up, down)
    upsampled = signal.resample_poly(baseband, up, down, window=fir)
    quarter = np.exp(0.5j * np.pi * np.arange(upsampled.size))
    real_if = np.real(upsampled * quarter)
    real_if *= adc_rms / np.sqrt(np.mean(real_if ** 2))
    limit = 1 << (bits - 1)
    samples = np.clip(np.round(real_if + dc_offset), -limit, limit - 1)
    return samples.astype(np.int16)


def write_capture(prefix, samples, sidecar):
    os.makedirs(os.path.dirname(os.path.abspath(prefix)), exist_ok=True)
    np.asarray(samples, dtype="<i2").tofile(prefix + ".bin")
    with open(prefix + ".json", "w") as handle:
        json.dump(sidecar, handle, indent=2, sort_keys=True)


# -----------------------------------------------------------------------------
# Whole transmitter
# -----------------------------------------------------------------------------
def transmit(config, symbols, cn_db=None, echoes=(), carrier_offset=0.0,
             noise_seed=1, adc_rms=400.0, dc_offset=0.0, lead_samples=0, drift=0.0,
             sampling_ppm=0.0):
    frame = build_cells(config, symbols)
    baseband = ofdm_modulate(frame["cells"], config.mode, config.guard)
    if lead_samples:
        baseband = np.concatenate([np.zeros(lead_samples, dtype=np.complex128), baseband])
    rng = np.random.default_rng(noise_seed)
    cell_power = np.mean(np.abs(frame["cells"]) ** 2)
    received = apply_channel(baseband, rng, cn_db, echoes, carrier_offset, config.nu,
                             cell_power, drift, sampling_ppm)
    frame["baseband"] = baseband
    frame["samples"] = baseband_to_if(received, config.bandwidth, adc_rms, dc_offset)
    frame["sidecar"] = dict(config.sidecar(), symbols=symbols, noise_seed=noise_seed,
                            cn_db=cn_db, lead_samples=lead_samples)
    return frame
