#!/usr/bin/env python3
# Scenes of the full-size and target cases

import argparse
import math
import os
import sys
from dataclasses import dataclass, field

import numpy as np

import scenes

RX_COUNT = 16


@dataclass
class Target:
    range_bin: float
    doppler_bin: float
    # Spatial frequencies in cycles per grid column and per grid row
    azimuth: float = 0.0
    elevation: float = 0.0
    amplitude: float = 1000.0


@dataclass
class Frame:
    log2_samples: int
    tx_count: int
    log2_doppler: int
    targets: list
    layout: str = "plain"
    noise: float = 3.0
    seed: int = 1
    tx_sequence: tuple = field(init=False)
    phases: object = None

    def __post_init__(self):
        self.tx_sequence = tuple(range(self.tx_count))


def grid_point(layout, slot, rx):
    # Column and row of virtual channel 16 slot + rx, as the antenna tables of cases_full.cpp
    if layout == "plain":
        return rx, slot
    if layout == "wide":
        if slot == 0 and rx == 1:
            return grid_point(layout, 0, 0)
        return rx + 10 * slot, (slot + 4 * (rx // 8)) % 16
    if layout == "rows":
        return slot, rx
    raise ValueError(f"unknown layout {layout}")


def synthesize(frame, noise_free=False):
    # Sum the targets as separable products: slow-time and channel phase times the fast-time tone
    samples = 1 << frame.log2_samples
    chirps = frame.tx_count << frame.log2_doppler
    rng = np.random.default_rng(frame.seed)

    chirp = np.arange(chirps)
    slot = chirp % frame.tx_count
    columns = np.zeros((frame.tx_count, RX_COUNT))
    rows = np.zeros((frame.tx_count, RX_COUNT))
    for p in range(frame.tx_count):
        for rx in range(RX_COUNT):
            columns[p, rx], rows[p, rx] = grid_point(frame.layout, p, rx)

    count = len(frame.targets)
    range_bin = np.array([t.range_bin for t in frame.targets])
    doppler_bin = np.array([t.doppler_bin for t in frame.targets])
    azimuth = np.array([t.azimuth for t in frame.targets])
    elevation = np.array([t.elevation for t in frame.targets])
    amplitude = np.array([t.amplitude for t in frame.targets])
    phase = rng.uniform(0.0, 1.0, count) if frame.phases is None else np.asarray(frame.phases)

    # Phase of each target per chirp and RX: [target, chirp, rx]
    spatial = (azimuth[:, None, None] * columns[None, slot, :]
               + elevation[:, None, None] * rows[None, slot, :])
    slow = doppler_bin[:, None] * chirp[None, :] / chirps + phase[:, None]
    weights = amplitude[:, None, None] * np.exp(2j * math.pi * (slow[:, :, None] + spatial))
    tones = np.exp(2j * math.pi * range_bin[:, None] * np.arange(samples)[None, :] / samples)
    signal = (weights.reshape(count, chirps * RX_COUNT).T @ tones).reshape(chirps, RX_COUNT, samples)
    if noise_free:
        return signal

    signal += frame.noise * (rng.standard_normal(signal.shape) + 1j * rng.standard_normal(signal.shape))
    parts = np.stack([signal.real, signal.imag], axis=-1)
    clipped = int(np.count_nonzero(np.abs(parts) > 32767))
    quantized = np.clip(np.rint(parts), -32768, 32767).astype("<i2")
    return quantized, clipped


def spread(ranges, doppler_span, level, seed, azimuth_span=0.4, elevation_span=0.3):
    # One target per range position, with random Doppler, angles and level
    rng = np.random.default_rng(seed)
    return [Target(r, float(rng.uniform(-doppler_span, doppler_span)),
                   float(rng.uniform(-azimuth_span, azimuth_span)),
                   float(rng.uniform(-elevation_span, elevation_span)),
                   float(level * rng.uniform(0.6, 1.0))) for r in ranges]


def lattice_pairs():
    # Two targets apart in azimuth on every even cell of ranges 2 to 126 and Doppler bins 0 to 66
    targets = []
    for r in range(2, 127, 2):
        for k in range(0, 67, 2):
            targets.append(Target(r, k, 0.125, 0.0, 50.0))
            targets.append(Target(r, k, -0.25, 0.0, 40.0))
    return targets


def dense_pairs():
    # Two targets apart in azimuth on every even cell of range group 1 (ranges 16 to 30) and every even
    # Doppler bin
    targets = []
    for r in range(16, 31, 2):
        for k in range(0, 64, 2):
            targets.append(Target(r, k, 0.125, 0.0, 50.0))
            targets.append(Target(r, k, -0.25, 0.0, 40.0))
    return targets


def rows_lattice(seed):
    # Integer cells three range bins and two Doppler bins apart in range groups 13 to 15
    rng = np.random.default_rng(seed)
    return [Target(208 + 3 * i, 2 * j, float(rng.uniform(-0.2, 0.2)), float(rng.uniform(-0.3, 0.3)), 100.0)
            for i in range(16) for j in range(32)]


def steady(count, frames, long_form):
    return [Frame(8, 4, 8, spread([20 + 37 * i + 5 * k + 0.3 for i in range(count)], 100, 500, 90 + k),
                  seed=95 + k) if long_form else
            Frame(6, 1, 8, spread([5 + 13 * i + 2 * k + 0.4 for i in range(count)], 100, 1500, 80 + k),
                  seed=85 + k)
            for k in range(frames)]


CASES = {
    "full-array": [Frame(9, 12, 6, spread([16 * g + 3.2 + (g % 7) * 1.4 for g in range(32)], 28, 400, 201,
                                          0.04, 0.2), layout="wide", seed=202)],
    "full-array-short": [Frame(6, 12, 4, spread([4.3, 11.6, 20.4, 27.1, 36.6, 43.2, 52.5, 59.4], 6, 1500, 211,
                                                0.04, 0.2), layout="wide", seed=212)],
    "full-cube": [Frame(9, 8, 7, spread([16 * g + 5.3 + (g % 5) * 1.7 for g in range(32)], 56, 400, 291 + k,
                                        0.04, 0.2), layout="wide", seed=293 + k) for k in range(2)],
    "full-range": [Frame(10, 1, 4, spread([16 * g + 7.4 for g in range(0, 32, 3)], 6, 1000, 221), seed=222)],
    "full-doppler": [Frame(6, 2, 8, spread([6.3, 19.7, 33.2, 50.6], 110, 1500, 231), seed=232)],
    "full-list": [Frame(7, 1, 7, lattice_pairs(), noise=2.0, seed=242)],
    "post-stall": [Frame(6, 1, 6, dense_pairs(), noise=2.0, seed=244)],
    "full-steady": steady(3, 4, True),
    "full-steady-short": steady(3, 3, False),
    "sustained": [Frame(9, 4, 4, spread([30.4 + 60 * i for i in range(8)], 6, 800, 260 + k), seed=265 + k)
                  for k in range(2)],
    "sustained-short": [Frame(9, 1, 4, spread([30.4 + 60 * i for i in range(8)], 6, 800, 270 + k),
                              seed=275 + k) for k in range(2)],
    "latency-rows": [Frame(9, 4, 6, rows_lattice(281), layout="rows", seed=282)],
}


def write(path, frame):
    quantized, clipped = synthesize(frame)
    scenes.write_scene(path, frame, quantized)
    peak = int(np.abs(quantized.astype(np.int32)).max())
    print(f"scenes: {os.path.basename(path)}: N={1 << frame.log2_samples} T={frame.tx_count} "
          f"D={1 << frame.log2_doppler} {len(frame.targets)} targets, layout {frame.layout}, peak {peak}")
    if clipped:
        print(f"scenes: {path}: {clipped} parts clipped", file=sys.stderr)
        return False
    return True


def main():
    parser = argparse.ArgumentParser(description="Write the scenes of the full-size and target cases")
    parser.add_argument("--out", required=True, help="folder for the scene files")
    parser.add_argument("--case", action="append", help="case to write (default: every case)")
    args = parser.parse_args()

    names = args.case or sorted(CASES)
    unknown = [name for name in names if name not in CASES]
    if unknown:
        print(f"scenes: unknown case {', '.join(unknown)}", file=sys.stderr)
        return 1
    os.makedirs(args.out, exist_ok=True)
    for name in names:
        for index, frame in enumerate(CASES[name]):
            if not write(os.path.join(args.out, f"{name}_f{index}.bin"), frame):
                return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
