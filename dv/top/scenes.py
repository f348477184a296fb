#!/usr/bin/env python3
# FMCW point-target scenes for the top-level tests

import argparse
import math
import os
import sys
from dataclasses import dataclass

import numpy as np

MAGIC = 0x43535248  # "HRSC"
VERSION = 1
HEADER_WORDS = 16
RX_COUNT = 16
MMIC_COUNT = 4


@dataclass
class Target:
    range_bin: float
    doppler_bin: float
    # Spatial frequencies in cycles per element: azimuth along RX, elevation along TX rows
    azimuth: float = 0.0
    elevation: float = 0.0
    amplitude: float = 1000.0


@dataclass
class Burst:
    # Interference tone on some RX of one chirp, clipped to the ADC range when it exceeds it
    chirp: int
    rx: tuple
    first: int
    length: int
    level: float
    cycles: float = 0.2


@dataclass
class Frame:
    log2_samples: int
    tx_sequence: tuple
    log2_doppler: int
    targets: list
    noise: float = 4.0
    seed: int = 1
    bursts: tuple = ()


def lattice(count_range, count_doppler, first_range, range_step, first_doppler, doppler_step,
            amplitude, seed):
    # Spread targets over a range-Doppler grid with random angles and levels
    rng = np.random.default_rng(seed)
    targets = []
    for i in range(count_range):
        for j in range(count_doppler):
            targets.append(Target(range_bin=first_range + range_step * i,
                                  doppler_bin=first_doppler + doppler_step * j,
                                  azimuth=float(rng.uniform(-0.4, 0.4)),
                                  elevation=float(rng.uniform(-0.3, 0.3)),
                                  amplitude=float(amplitude * rng.uniform(0.6, 1.0))))
    return targets


def pairs(cells, first_azimuth, second_azimuth, first_level, second_level):
    # Two targets per cell, apart in azimuth, so each detection has two peaks
    targets = []
    for range_bin, doppler_bin in cells:
        targets.append(Target(range_bin, doppler_bin, first_azimuth, 0.05, first_level))
        targets.append(Target(range_bin, doppler_bin, second_azimuth, 0.05, second_level))
    return targets


SMALL = dict(log2_samples=6, tx_sequence=(0, 1), log2_doppler=4)

CASES = {
    "smoke": [Frame(**SMALL, targets=[Target(9.4, 3.3, 0.13, 0.10, 2000.0)], seed=11)],
    "backpressure": [Frame(**SMALL, targets=[Target(9.4, 3.3, 0.13, 0.10, 2000.0)], seed=11)],
    "review-1": [Frame(log2_samples=6, tx_sequence=(0,), log2_doppler=6,
                       targets=[Target(12.2, -7.6, -0.21, 0.0, 2000.0)], seed=21)],
    "review-2": [
        Frame(**SMALL, targets=[Target(17.6, -2.4, 0.08, 0.12, 1800.0)], seed=31),
        Frame(log2_samples=7, tx_sequence=(2, 0, 1), log2_doppler=4,
              targets=[Target(30.3, 5.1, -0.17, 0.06, 1500.0),
                       Target(40.7, -3.2, 0.27, -0.09, 1200.0)], seed=32),
    ],
    "review-3": [Frame(**SMALL,
                       targets=pairs([(5, 2), (11, -4), (17, 5), (23, -1), (28, 3), (14, -6)],
                                     0.125, -0.25, 2000.0, 1500.0), seed=41)],
    "review-4": [
        Frame(**SMALL, targets=[Target(20.2, -4.7, 0.31, -0.05, 2000.0)], seed=51),
        Frame(**SMALL, targets=[Target(7.8, 6.1, -0.06, 0.15, 1700.0)], seed=52),
    ],
    "review-8": [
        Frame(**SMALL, targets=[Target(11.7, 4.3, -0.16, 0.07, 2000.0)], seed=111),
        Frame(**SMALL, targets=[Target(19.2, -3.6, 0.24, -0.1, 1900.0)], seed=112),
        Frame(**SMALL, targets=[Target(24.5, 1.8, 0.05, 0.14, 2000.0)], seed=113),
    ],
    "ingress-faults": [Frame(**SMALL, targets=[Target(15.1, 1.4, 0.19, 0.0, 2000.0)], seed=61)],
    "mem-error": [
        Frame(**SMALL, targets=[Target(25.3, -5.2, 0.22, 0.08, 2000.0)], seed=71),
        Frame(**SMALL, targets=[Target(10.6, 2.7, -0.12, 0.02, 1900.0)], seed=72),
    ],
    "adc-interference": [Frame(**SMALL, targets=[Target(12.3, -3.4, 0.11, 0.07, 2000.0)], seed=91,
                               bursts=(Burst(0, (0, 1, 2, 3), 0, 4, 40000.0),
                                       Burst(3, (5, 9), 20, 9, 14000.0, 0.35),
                                       Burst(8, (12, 13, 14, 15), 60, 4, 45000.0),
                                       Burst(13, (1, 8, 15), 0, 2, 20000.0),
                                       Burst(13, (1, 8, 15), 62, 2, 38000.0),
                                       Burst(20, (6,), 31, 1, 26000.0),
                                       Burst(26, (10, 11), 40, 12, 9000.0, 0.05),
                                       Burst(31, (0, 7, 8, 15), 63, 1, 33000.0))),
                         Frame(**SMALL, targets=[Target(22.8, 5.3, -0.18, 0.02, 1900.0)], seed=92,
                               bursts=(Burst(0, (2, 3, 4, 11), 0, 3, 47000.0, 0.3),
                                       Burst(6, (8, 9, 10, 11, 12), 30, 5, 16000.0),
                                       Burst(19, (15,), 63, 1, 50000.0),
                                       Burst(31, (0, 5, 10), 61, 3, 46000.0, 0.45)))],
    "raw-capture": [Frame(**SMALL, targets=[Target(18.7, 2.2, -0.09, 0.04, 2000.0)], seed=93),
                    Frame(log2_samples=4, tx_sequence=(0, 1), log2_doppler=4,
                          targets=[Target(5.2, -4.3, 0.18, 0.06, 2000.0)], seed=94)],
    "raw-full": [
        Frame(log2_samples=6, tx_sequence=(0, 1), log2_doppler=6,
              targets=[Target(21.4, 9.6, 0.16, -0.08, 2000.0)], seed=95),
        Frame(log2_samples=9, tx_sequence=(0,), log2_doppler=4,
              targets=[Target(11.2, -2.3, -0.14, 0.0, 2000.0)], seed=96),
        Frame(log2_samples=9, tx_sequence=(0,), log2_doppler=4,
              targets=[Target(27.5, 4.6, 0.23, 0.0, 2000.0)], seed=99),
    ],
    "raw-stress": [
        Frame(log2_samples=6, tx_sequence=(0, 1), log2_doppler=6,
              targets=[Target(17.3, -11.2, 0.09, 0.12, 2000.0)], seed=103),
        Frame(**SMALL, targets=[Target(8.6, 5.5, -0.31, -0.04, 2000.0)], seed=104),
    ],
    "raw-frames": [
        Frame(**SMALL, targets=[Target(10.1, 3.9, 0.26, 0.0, 2000.0)], seed=106),
        Frame(**SMALL, targets=[Target(23.9, -6.6, -0.11, 0.08, 2000.0)], seed=107),
    ],
    "chirp-deadline": [Frame(**SMALL, targets=[Target(16.4, -2.7, 0.14, 0.06, 2000.0)], seed=110)],
    "raw-back-to-back": [
        Frame(log2_samples=4, tx_sequence=(0,), log2_doppler=4,
              targets=[Target(5.3, 3.2, 0.17, 0.0, 2000.0)], seed=112),
        Frame(log2_samples=4, tx_sequence=(0,), log2_doppler=4,
              targets=[Target(9.6, -5.4, -0.22, 0.0, 2000.0)], seed=113),
    ],
    "skid-full": [Frame(**SMALL, targets=[Target(13.8, -1.7, 0.05, -0.15, 2000.0)], seed=105)],
    "late-faults": [Frame(**SMALL, targets=[Target(19.6, -4.2, 0.17, 0.05, 2000.0)], seed=114)],
    "cutoff-example": [Frame(**SMALL, targets=[Target(12.4, 2.8, -0.21, 0.08, 2000.0)], seed=115)],
    "raw-frame-order": [
        Frame(log2_samples=4, tx_sequence=(0,), log2_doppler=4,
              targets=[Target(6.2, -3.7, 0.12, 0.0, 2000.0)], seed=116),
        Frame(log2_samples=4, tx_sequence=(0,), log2_doppler=4,
              targets=[Target(11.3, 4.6, -0.19, 0.0, 2000.0)], seed=117),
    ],
    "raw-frame-order-full": [
        Frame(log2_samples=4, tx_sequence=(0,), log2_doppler=4,
              targets=[Target(7.4, -2.4, 0.21, 0.0, 2000.0)], seed=118),
        Frame(log2_samples=4, tx_sequence=(0,), log2_doppler=4,
              targets=[Target(10.1, 5.2, -0.14, 0.0, 2000.0)], seed=119),
    ],
    "range-saturation": [
        Frame(log2_samples=10, tx_sequence=(0,), log2_doppler=4,
              targets=[Target(9.0, 2.6, 0.12, 0.0, 22000.0), Target(20.4, -5.1, -0.2, 0.0, 900.0)], seed=101),
        Frame(log2_samples=10, tx_sequence=(0,), log2_doppler=4,
              targets=[Target(9.0, -3.4, -0.07, 0.0, 22000.0), Target(25.7, 4.2, 0.15, 0.0, 900.0)], seed=102),
    ],
    "saturation-edge": [
        Frame(log2_samples=9, tx_sequence=(0,), log2_doppler=4,
              targets=[Target(9.3, 2.6, 0.12, 0.0, 2000.0)], seed=108,
              bursts=(Burst(15, tuple(range(RX_COUNT)), 0, 512, 30000.0, 511 / 512),)),
        Frame(log2_samples=9, tx_sequence=(0,), log2_doppler=4,
              targets=[Target(14.6, -4.1, -0.09, 0.0, 2000.0)], seed=109,
              bursts=(Burst(0, tuple(range(RX_COUNT)), 0, 512, 30000.0, 0.5),)),
    ],
    "skew": [
        Frame(**SMALL, targets=[Target(14.6, 4.4, 0.21, -0.11, 2000.0)], seed=97),
        Frame(**SMALL, targets=[Target(26.1, -6.2, -0.28, 0.09, 1800.0)], seed=98),
    ],
    "latency": [Frame(log2_samples=9, tx_sequence=(0, 1, 2, 3), log2_doppler=6,
                      targets=lattice(60, 10, 10.0, 4.0, -30.0, 6.0, 160.0, 81),
                      noise=3.0, seed=82)],
}


# Abort, reset, sequencer and corner cases
def small(seed, count=1):
    # Point targets in the kept bins of N = 64, K = 32, one per frame unless asked
    rng = np.random.default_rng(seed)
    targets = [Target(float(rng.uniform(4.0, 27.0)), float(rng.uniform(-7.0, 7.0)),
                      float(rng.uniform(-0.3, 0.3)), float(rng.uniform(-0.2, 0.2)),
                      float(rng.uniform(1500.0, 2000.0))) for _ in range(count)]
    return Frame(**SMALL, targets=targets, seed=seed)


WIDE = dict(log2_samples=7, tx_sequence=(2, 0, 1), log2_doppler=4)
# Five targets up the range axis, the last near the end of the map, and targets over the whole map, whose
# detections back up CFAR behind the angle engine
SPREAD = [Target(6.3, 2.2, 0.10, 0.05, 1800.0), Target(12.7, -4.1, -0.20, 0.0, 1600.0),
          Target(18.2, 5.3, 0.25, -0.10, 1700.0), Target(24.6, -1.7, -0.05, 0.10, 1500.0),
          Target(29.4, 3.6, 0.15, -0.05, 1900.0)]
DENSE = lattice(6, 4, 3.3, 4.5, -6.2, 3.6, 1800.0, 352)
PAIRS = pairs([(5, 2), (11, -4), (17, 5), (23, -1), (28, 3), (14, -6)], 0.125, -0.25, 2000.0, 1500.0)

CASES.update({
    "abort-ingest": [small(301), small(302)],
    "abort-post": [small(303), small(304), small(333)],
    "abort-overlap": [small(305), small(306), small(307)],
    "reset-traffic": [small(308), small(309), small(310)],
    "chirp-gap": [small(311)],
    "stalled-mmic": [small(312)],
    "desc-change": [small(313),
                    Frame(**WIDE, targets=[Target(30.3, 5.1, -0.17, 0.06, 1500.0),
                                           Target(40.7, -3.2, 0.27, -0.09, 1200.0)], seed=314)],
    "list-overflow": [Frame(**SMALL, targets=PAIRS, seed=315), Frame(**SMALL, targets=PAIRS, seed=316)],
    "write-error": [small(317 + k, 2) for k in range(5)],
    "write-error-decerr": [small(317 + k, 2) for k in range(5)],
    "raw-error": [small(334, 2), small(335, 2), small(336, 2)],
    "response-errors": [small(337, 2), small(338, 2), small(339, 2)],
    "mem-throttle": [Frame(log2_samples=7, tx_sequence=(0, 1), log2_doppler=4,
                           targets=lattice(4, 2, 5.3, 15.0, -4.2, 7.0, 1800.0, 341), seed=342)],
    "abort-phases": [Frame(**SMALL, targets=DENSE if k < 2 else SPREAD, seed=343 + k) for k in range(6)],
    "abort-after-header": [small(351 + k, 2) for k in range(3)],
    "abort-window": [Frame(**SMALL, targets=PAIRS, seed=361 + k) for k in range(4)] + [small(365)],
    "seq-regs": [small(322 + k) for k in range(5)],
    "random": [small(327, 2), Frame(**WIDE, targets=[Target(21.6, 4.2, 0.2, -0.1, 1600.0)], seed=328),
               small(329, 3), Frame(**WIDE, targets=[Target(35.1, -6.3, -0.1, 0.05, 1800.0),
                                                     Target(9.7, 1.6, 0.3, 0.0, 1400.0)], seed=330),
               small(331, 2)],
    "reduced": [Frame(log2_samples=8, tx_sequence=(0, 1, 2, 3), log2_doppler=4,
                      targets=[Target(37.4, 3.3, 0.11, 0.07, 1500.0),
                               Target(101.2, -5.6, -0.23, -0.04, 1300.0)], seed=332)],
})


# Header checks of the ingress ports and descriptor limits of the sequencer
CASES.update({
    "header-checks": [small(371, 2), small(374)],
    "desc-limits": [small(372)],
    "stray-responses": [small(373, 2)],
    "abort-burst": [small(381 + k) for k in range(24)],
    "read-interleave": [Frame(log2_samples=7, tx_sequence=(0,), log2_doppler=4,
                              targets=lattice(8, 2, 5.3, 7.0, -4.2, 7.0, 1800.0, 375), seed=376)],
})


# Aborts against a throttled memory: N = 32, K = 32, T = 1, D = 16 in every frame
def mid(seed, count):
    rng = np.random.default_rng(seed)
    targets = [Target(float(rng.uniform(2.0, 30.0)), float(rng.uniform(-7.0, 7.0)),
                      float(rng.uniform(-0.3, 0.3)), 0.0, float(rng.uniform(1500.0, 2000.0))) for _ in range(count)]
    return Frame(log2_samples=5, tx_sequence=(0,), log2_doppler=4, targets=targets, seed=seed)


CASES.update({
    "abort-memory-post": [mid(401 + k, 8 if k % 2 == 0 else 2) for k in range(30)],
    "abort-memory-output": [mid(501 + k, 8 if k % 2 == 0 else 2) for k in range(32)],
    "abort-memory-ingest": [mid(431 + k, 2) for k in range(39)],
    "read-interleave-long": [Frame(log2_samples=7, tx_sequence=(0, 1, 2, 3), log2_doppler=4,
                                   targets=lattice(16, 4, 3.3, 7.7, -6.2, 4.1, 1000.0, 481), seed=482)],
})


# Cover points that no other case reaches
CASES.update({
    "reduced-corners": [Frame(log2_samples=7, tx_sequence=(0,), log2_doppler=6,
                              targets=[Target(37.4, 12.3, 0.11, 0.07, 1800.0),
                                       Target(90.2, -25.6, -0.23, -0.04, 1600.0)], seed=401),
                        Frame(log2_samples=4, tx_sequence=(0, 1, 2, 3), log2_doppler=6,
                              targets=[Target(5.3, 20.2, 0.15, 0.10, 1800.0),
                                       Target(11.6, -9.4, -0.20, -0.05, 1600.0)], seed=402)],
    "write-hold": [small(403, 2)],
})


# Legal input at the edges of the bound checkers
TINY = dict(log2_samples=4, tx_sequence=(0,), log2_doppler=4)
CASES.update({
    "timer-close-1024": [Frame(log2_samples=4, tx_sequence=(0, 1, 2, 3), log2_doppler=8,
                               targets=[Target(6.4, 20.5, 0.12, 0.05, 2000.0)], seed=601),
                         Frame(log2_samples=4, tx_sequence=tuple(range(8)), log2_doppler=7,
                               targets=[Target(9.3, -11.2, -0.18, 0.1, 2000.0)], seed=602)],
    "abort-read-stall": [Frame(**TINY, targets=[Target(5.6, 3.3, 0.14, 0.0, 2000.0)], seed=611),
                         Frame(**TINY, targets=[Target(10.2, -4.6, -0.22, 0.0, 1800.0)], seed=612)],
    "same-cycle-headers": [Frame(**TINY, targets=[Target(7.3, 2.4, 0.09, 0.0, 2000.0)], seed=621)],
})

# One-beat fragments, the list-overflow counter and a stray read beat, at N = 16, T = 1, D = 16
# Strong targets half a cell off in range and Doppler, whose cells clamp and tie at MAP_SHIFT 0, two of them apart
# in azimuth so that detections have second peaks
CLAMPED = [Target(3.5, 2.5, 0.12, 0.0, 3000.0), Target(3.5, 2.5, -0.25, 0.0, 2400.0),
           Target(9.5, -4.5, -0.18, 0.0, 3200.0)]

CASES.update({
    "one-beat-fragment": [Frame(**TINY, targets=[Target(5.3, 3.2, 0.17, 0.0, 2000.0)], seed=601),
                          Frame(**TINY, targets=[Target(9.6, -5.4, -0.22, 0.0, 2000.0)], seed=602)],
    "overflow-count": [Frame(**TINY, targets=[], noise=0.0, seed=603),
                       Frame(**TINY, targets=CLAMPED, seed=604)],
    "stray-read-waiting": [Frame(**TINY, targets=[Target(6.2, -3.7, 0.12, 0.0, 2000.0)], seed=605)],
})


def wide(seed, count):
    # Point targets in the kept bins of N = 128, K = 48 with three TX slots
    rng = np.random.default_rng(seed)
    targets = [Target(float(rng.uniform(4.0, 43.0)), float(rng.uniform(-7.0, 7.0)),
                      float(rng.uniform(-0.3, 0.3)), float(rng.uniform(-0.2, 0.2)),
                      float(rng.uniform(1200.0, 2000.0))) for _ in range(count)]
    return Frame(**WIDE, targets=targets, seed=seed)


def random_frames(seed):
    # Frames of the case random-<seed>: the small shape in frames 0, 2 and 4, the wide one in 1 and 3
    rng = np.random.default_rng(seed)
    frames = []
    for index in range(5):
        count = int(rng.integers(1, 4))
        frame_seed = 100000 + 10 * seed + index
        frames.append(small(frame_seed, count) if index % 2 == 0 else wide(frame_seed, count))
    return frames


# Shapes of random-stress-<seed> beside the small ones: the largest N, T, D and K, and T D of 256
STRESS_CORNERS = [(10, (0,), 4), (4, tuple(range(12)), 4), (4, (0,), 8), (9, (1,), 4), (4, (3, 1, 0, 2, 7, 5, 6, 4), 5)]


def stress_shape(rng, corner):
    # Draw log2 N, the TX slot sequence and log2 D, a corner of the limits when asked
    if corner:
        return STRESS_CORNERS[int(rng.integers(len(STRESS_CORNERS)))]
    while True:
        log2_samples = int(rng.integers(4, 8))
        tx_count = int(rng.integers(1, 5))
        log2_doppler = int(rng.integers(4, 6))
        if (tx_count << log2_doppler) * (8 << log2_samples) <= 40000:
            break
    tx_sequence = tuple(int(t) for t in rng.permutation(12)[:tx_count])
    return log2_samples, tx_sequence, log2_doppler


def stress_frame(rng, shape, seed):
    # Up to three targets anywhere in the first 16 range bins, and interference bursts in some frames
    log2_samples, tx_sequence, log2_doppler = shape
    doppler = 1 << log2_doppler
    chirps = len(tx_sequence) * doppler
    samples = 1 << log2_samples
    targets = [Target(float(rng.uniform(1.0, 15.0)), float(rng.uniform(-doppler / 2 + 1, doppler / 2 - 1)),
                      float(rng.uniform(-0.3, 0.3)), float(rng.uniform(-0.2, 0.2)),
                      float(rng.uniform(1200.0, 2000.0))) for _ in range(int(rng.integers(0, 4)))]
    bursts = []
    if rng.random() < 0.4:
        for _ in range(int(rng.integers(1, 6))):
            length = int(rng.integers(1, min(samples, 12) + 1))
            rx = tuple(int(r) for r in rng.permutation(16)[:int(rng.integers(1, 5))])
            bursts.append(Burst(int(rng.integers(chirps)), rx, int(rng.integers(samples - length + 1)), length,
                                float(rng.uniform(8000.0, 50000.0)), float(rng.uniform(0.05, 0.4))))
    return Frame(log2_samples=log2_samples, tx_sequence=tx_sequence, log2_doppler=log2_doppler, targets=targets,
                 seed=seed, bursts=tuple(bursts))


def stress_frames(seed):
    # Frames of random-stress-<seed>: two shapes, one of them a corner in half of the seeds, in a drawn order
    rng = np.random.default_rng(500000 + seed)
    shapes = [stress_shape(rng, False), stress_shape(rng, rng.random() < 0.5)]
    order = [0] + [int(rng.integers(2)) for _ in range(4)]
    return [stress_frame(rng, shapes[which], 200000 + 10 * seed + index) for index, which in enumerate(order)]


def case_frames(name):
    # Frames of a listed case, of random-<seed> or of random-stress-<seed>, None for any other name
    if name in CASES:
        return CASES[name]
    stress = "random-stress-"
    digits = name[len(stress):]
    if name.startswith(stress) and digits.isdigit() and 0 < int(digits) < 1000000:
        return stress_frames(int(digits))
    prefix = "random-"
    digits = name[len(prefix):]
    if name.startswith(prefix) and digits.isdigit() and 0 < int(digits) < 1000000:
        return random_frames(int(digits))
    return None


def synthesize(frame):
    # Sum the targets as separable products so that large scenes stay fast
    samples = 1 << frame.log2_samples
    tx_count = len(frame.tx_sequence)
    chirps = tx_count << frame.log2_doppler
    rng = np.random.default_rng(frame.seed)

    chirp = np.arange(chirps)
    tx = np.array(frame.tx_sequence)[chirp % tx_count]
    rx = np.arange(RX_COUNT)
    n = np.arange(samples)

    count = len(frame.targets)
    range_bin = np.array([t.range_bin for t in frame.targets])
    doppler_bin = np.array([t.doppler_bin for t in frame.targets])
    azimuth = np.array([t.azimuth for t in frame.targets])
    elevation = np.array([t.elevation for t in frame.targets])
    amplitude = np.array([t.amplitude for t in frame.targets])
    phase = rng.uniform(0.0, 1.0, count)

    # Slow-time and channel phase of each target: [target, chirp, rx]
    slow = (doppler_bin[:, None] * chirp[None, :] / chirps + elevation[:, None] * tx[None, :]
            + phase[:, None])
    spatial = azimuth[:, None] * rx[None, :]
    weights = amplitude[:, None, None] * np.exp(
        2j * math.pi * (slow[:, :, None] + spatial[:, None, :]))

    # Fast-time tone of each target: [target, n]
    tones = np.exp(2j * math.pi * range_bin[:, None] * n[None, :] / samples)

    signal = (weights.reshape(count, chirps * RX_COUNT).T @ tones).reshape(chirps, RX_COUNT,
                                                                           samples)
    signal += frame.noise * (rng.standard_normal(signal.shape)
                             + 1j * rng.standard_normal(signal.shape))

    parts = np.stack([signal.real, signal.imag], axis=-1)
    clipped = int(np.count_nonzero(np.abs(parts) > 32767))

    # Add the interference bursts, which may drive the ADC into its limits
    for burst in frame.bursts:
        span = np.arange(burst.length)
        tone = burst.level * np.exp(2j * math.pi * burst.cycles * span)
        for rx_index in burst.rx:
            first = burst.first
            parts[burst.chirp, rx_index, first:first + burst.length, 0] += tone.real
            parts[burst.chirp, rx_index, first:first + burst.length, 1] += tone.imag
    quantized = np.clip(np.rint(parts), -32768, 32767).astype("<i2")
    return quantized, clipped


def write_scene(path, frame, quantized):
    # Order the payload as the fragments carry it: [chirp][mmic][n][rx of the MMIC][I, Q]
    chirps, _, samples, _ = quantized.shape
    payload = quantized.reshape(chirps, MMIC_COUNT, 4, samples, 2).transpose(0, 1, 3, 2, 4)

    header = np.zeros(HEADER_WORDS, dtype="<u4")
    header[0] = MAGIC
    header[1] = VERSION
    header[2] = frame.log2_samples
    header[3] = len(frame.tx_sequence)
    header[4] = frame.log2_doppler
    header[5] = len(frame.targets)
    for slot, index in enumerate(frame.tx_sequence):
        header[6 + slot // 8] |= index << (4 * (slot % 8))

    with open(path, "wb") as handle:
        handle.write(header.tobytes())
        handle.write(np.ascontiguousarray(payload).astype("<i2").tobytes())


def main():
    parser = argparse.ArgumentParser(description="Write the scenes of the top-level tests")
    parser.add_argument("--out", required=True, help="folder for the scene files")
    parser.add_argument("--case", action="append", help="case to write (default: every case)")
    args = parser.parse_args()

    names = args.case or sorted(CASES)
    unknown = [name for name in names if case_frames(name) is None]
    if unknown:
        print(f"scenes: unknown case {', '.join(unknown)}", file=sys.stderr)
        return 1

    os.makedirs(args.out, exist_ok=True)
    for name in names:
        for index, frame in enumerate(case_frames(name)):
            quantized, clipped = synthesize(frame)
            path = os.path.join(args.out, f"{name}_f{index}.bin")
            write_scene(path, frame, quantized)

            # Report each file, and refuse a scene that clipped the ADC range
            peak = int(np.abs(quantized.astype(np.int32)).max())
            print(f"scenes: {name} frame {index}: N={1 << frame.log2_samples} "
                  f"T={len(frame.tx_sequence)} D={1 << frame.log2_doppler} "
                  f"{len(frame.targets)} targets, {len(frame.bursts)} bursts, peak {peak}, "
                  f"{int(np.count_nonzero(np.abs(quantized.astype(np.int32)) >= 32767))} parts at the "
                  f"ADC limits, written to {path}")
            if clipped:
                print(f"scenes: {name} frame {index}: {clipped} parts clipped", file=sys.stderr)
                return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
