#!/usr/bin/env python3
# Accuracy and detection of the fixed-point chain against a float64 chain

import argparse
import math
import os
import subprocess
import sys

import numpy as np
from scipy import stats

import scenes
import scenes_full
from scenes_full import Frame, Target

# Scene sizes of the accuracy and detection cases in cases_full.cpp
LOG2_SAMPLES = 8
TX_COUNT = 4
CHANNELS = 16 * TX_COUNT
LOG2_DOPPLER = 6
KEPT = 128
NOISE = 4.0

ACCURACY_SCENES = 8
ACCURACY_TARGETS = 6
ACCURACY_REALIZATIONS = 3
LOSS_LIMIT_DB = 0.5
ANGLE_LIMIT_BINS = 0.05

STRONG_LEVELS_DB = (35.0, 40.0, 45.0, 50.0, 55.0, 60.0)
STRONG_NOISE = 64.0
STRONG_SNR_DB = 30.0

DETECTION_SCENES = 25
DETECTION_TARGETS = 30
DETECTION_SNR_DB = 15.0
DETECTION_REQUIRED = 0.98
NOISE_FRAMES = 25


def hann(length):
    return np.round(32767 * (0.5 - 0.5 * np.cos(2 * np.pi * np.arange(length) / length))) / 32768


def cell_gain(window, offset):
    # Power gain of a windowed tone offset bins from the centre of its cell, against the window's noise gain
    phase = np.exp(2j * np.pi * offset * np.arange(len(window)) / len(window))
    return abs((window * phase).sum()) ** 2 / (window ** 2).sum()


def amplitude_for(snr_db, range_bin, doppler_bin, noise):
    # Input amplitude of a target whose per-channel SNR is snr_db: its power per virtual channel in its own
    # range-Doppler cell against the mean noise power of a cell, input rounding included in the noise
    gain = cell_gain(hann(1 << LOG2_SAMPLES), range_bin - round(range_bin)) * \
        cell_gain(hann(1 << LOG2_DOPPLER), doppler_bin - round(doppler_bin))
    return math.sqrt(10 ** (snr_db / 10) * 2 * (noise ** 2 + 1 / 12) / gain)


def per_channel_db(integrated_db):
    # Per-channel SNR of a target at integrated_db at the detector, where the sum over the V channels raises the
    # target's excess V times and the spread of a noise cell sqrt(V) times
    return integrated_db - 5 * math.log10(CHANNELS)


def frame_of(targets, seed, noise, phases=None):
    frame = Frame(LOG2_SAMPLES, TX_COUNT, LOG2_DOPPLER, targets, noise=noise, seed=seed)
    frame.phases = phases
    return frame


# ---------------------------------------------------------------------------
# Scenes


def accuracy_scenes(noise):
    # Six targets per scene, apart in range and in Doppler, levels from 10 to 60 dB spread over the scenes.
    # Each scene comes in several noise realizations with the same targets and phases.
    rng = np.random.default_rng(500)
    levels = rng.permutation(np.linspace(10.0, 60.0, ACCURACY_SCENES * ACCURACY_TARGETS))
    scenes_list = []
    for s in range(ACCURACY_SCENES):
        dopplers = rng.choice(np.arange(-28, 29, 5), ACCURACY_TARGETS, replace=False)
        targets = []
        for i in range(ACCURACY_TARGETS):
            level = float(levels[s * ACCURACY_TARGETS + i])
            range_bin = 8 + 20 * i + int(rng.integers(0, 4))
            targets.append(Target(range_bin, int(dopplers[i]), float(rng.uniform(-0.4, 0.4)),
                                  float(rng.uniform(-0.3, 0.3)),
                                  amplitude_for(level, range_bin, int(dopplers[i]), noise)))
            targets[-1].level = level
        phases = rng.uniform(0.0, 1.0, ACCURACY_TARGETS)
        scenes_list.append([frame_of(targets, 510 + 10 * s + n, noise, phases)
                            for n in range(ACCURACY_REALIZATIONS)])
    return scenes_list


def strong_scene():
    # Six targets of 35 to 60 dB on whole cells at the top noise level, one per range group pair
    rng = np.random.default_rng(550)
    dopplers = (-27, -15, -4, 6, 17, 28)
    targets = []
    for i, level in enumerate(STRONG_LEVELS_DB):
        range_bin = 12 + 20 * i
        targets.append(Target(range_bin, dopplers[i], float(rng.uniform(-0.4, 0.4)), float(rng.uniform(-0.3, 0.3)),
                              amplitude_for(level, range_bin, dopplers[i], STRONG_NOISE)))
        targets[-1].level = level
    return frame_of(targets, 560, STRONG_NOISE, rng.uniform(0.0, 1.0, len(targets)))


def beside(detections, cell, doppler):
    # Detections within two bins of a cell in range and Doppler, the cell itself excluded
    r, k = cell
    near = (np.abs(detections[:, 0] - r) <= 2) & (np.abs(circular(detections[:, 1] - k, doppler)) <= 2)
    own = (detections[:, 0] == r) & (detections[:, 1] == k)
    return [(int(d[0]), int(d[1])) for d in detections[near & ~own]]


def detection_scenes(noise):
    # Targets in random slots of a 12-bin by 10-bin grid, at random fractional cells within a bin of the slot centre
    rng = np.random.default_rng(600)
    doppler = 1 << LOG2_DOPPLER
    slots = [(6 + 12 * i, -doppler / 2 + 5 + 10 * j) for i in range(10) for j in range(doppler // 10)]
    frames = []
    for s in range(DETECTION_SCENES):
        chosen = rng.choice(len(slots), DETECTION_TARGETS, replace=False)
        targets = []
        for c in chosen:
            range_bin = slots[c][0] + float(rng.uniform(-1, 1))
            doppler_bin = slots[c][1] + float(rng.uniform(-1, 1))
            targets.append(Target(range_bin, doppler_bin, float(rng.uniform(-0.4, 0.4)),
                                  float(rng.uniform(-0.3, 0.3)),
                                  amplitude_for(per_channel_db(DETECTION_SNR_DB), range_bin, doppler_bin, noise)))
        frames.append(frame_of(targets, 610 + s, noise))
    return frames


def noise_scenes(noise):
    return [frame_of([], 710 + s, noise) for s in range(NOISE_FRAMES)]


def write_scene(path, frame):
    quantized, clipped = scenes_full.synthesize(frame)
    if clipped:
        raise SystemExit(f"accuracy: {path}: {clipped} parts clipped")
    scenes.write_scene(path, frame, quantized)
    return quantized


# ---------------------------------------------------------------------------
# Model results


def read_model(path):
    data = open(path, "rb").read()
    words = np.frombuffer(data, "<u4", 32)
    if words[0] != 0x4C444D48 or words[1] != 1:
        raise SystemExit(f"accuracy: {path} is not a model dump")
    log2_samples, tx, log2_doppler, kept, log2_az, forwarded, records = (int(w) for w in words[2:9])
    samples, doppler, channels = 1 << log2_samples, 1 << log2_doppler, 16 * tx
    model = {"desc": words[16:32].copy(), "tx": tx, "samples": samples, "doppler": doppler, "kept": kept,
             "azimuth": 1 << log2_az, "channels": channels,
             "saturation": (int(words[10]), int(words[11]), int(words[12])), "map_clamp": int(words[13])}
    at = 128

    def take(dtype, count):
        nonlocal at
        array = np.frombuffer(data, dtype, count, at)
        at += array.nbytes
        return array

    model["range_window"] = take("<i2", samples) / 32768
    model["doppler_window"] = take("<i2", doppler) / 32768
    cal = take("<i2", 32).reshape(16, 2)
    model["rx_cal"] = (cal[:, 0] + 1j * cal[:, 1]) / 16384
    cal = take("<i2", 2 * channels).reshape(channels, 2)
    model["va_cal"] = (cal[:, 0] + 1j * cal[:, 1]) / 16384
    model["antenna"] = take("<u2", channels)
    out = take("<i2", kept * doppler * channels * 2).reshape(kept, doppler, channels, 2).astype(np.float64)
    model["doppler_out"] = out[..., 0] + 1j * out[..., 1]
    model["map"] = take("<u2", kept * doppler).reshape(kept, doppler)
    model["detections"] = take("<u2", 4 * forwarded).reshape(forwarded, 4)[:, :3].astype(int)
    raw = take("u1", 16 * records).reshape(records, 16)
    halves = raw[:, :12].copy().view("<u2").reshape(records, 6)
    model["records"] = [{"range": int(h[0]), "doppler": int(h[1]), "azimuth": int(np.int16(h[2])) / 256,
                         "elevation": int(np.int16(h[3])) / 256, "flags": int(h[5])} for h in halves]
    cube = take("<i2", channels * doppler * kept * 2).reshape(channels, doppler, kept, 2).astype(np.float64)
    model["cube"] = cube[..., 0] + 1j * cube[..., 1]

    # Gain of the fixed-point chain: every scaled FFT stage and both output shifts halve
    desc = model["desc"]
    range_scale = int(desc[3]) & 0x3FF & ((1 << log2_samples) - 1)
    range_shift = (int(desc[3]) >> 10) & 0xF
    doppler_scale = (int(desc[3]) >> 14) & 0xFF & ((1 << log2_doppler) - 1)
    doppler_shift = (int(desc[3]) >> 22) & 0xF
    model["gain"] = 2.0 ** -(bin(range_scale).count("1") + range_shift + bin(doppler_scale).count("1")
                             + doppler_shift)
    model["map_shift"] = (int(desc[3]) >> 26) & 0x1F
    return model


def cfar_headroom(model):
    # CFAR of the specification on the model's map: the local peaks, and how far both offsets could rise before each
    # cell fails its thresholds (negative where it already fails)
    word12, word13 = int(model["desc"][12]), int(model["desc"][13])
    guard_range, train_range, rank = word12 & 0x1F, (word12 >> 5) & 0x1F, (word12 >> 10) & 0x3F
    guard_doppler, train_log2 = (word12 >> 16) & 0x7, (word12 >> 19) & 0x7
    offset_range, offset_doppler = word13 & 0xFFFF, word13 >> 16
    cells = model["map"].astype(np.int64)
    kept, doppler = cells.shape

    # Order statistic along range, positions outside the map at 65,535
    edge = guard_range + train_range
    padded = np.full((kept + 2 * edge, doppler), 65535, np.int64)
    padded[edge:edge + kept] = cells
    sides = list(range(-edge, -guard_range)) + list(range(guard_range + 1, edge + 1))
    ordered = np.sort(np.stack([padded[edge + o:edge + o + kept] for o in sides]), axis=0)[rank - 1]

    # Cell average along Doppler with wraparound
    train = 1 << train_log2
    sides = list(range(-guard_doppler - train, -guard_doppler)) + \
        list(range(guard_doppler + 1, guard_doppler + train + 1))
    average = sum(np.roll(cells, -o, axis=1) for o in sides) >> (train_log2 + 1)

    # Local peak over the eight neighbours, rows outside the map ignored
    peak = np.ones(cells.shape, bool)
    padded = np.full((kept + 2, doppler), -1, np.int64)
    padded[1:kept + 1] = cells
    for dr in (-1, 0, 1):
        for dk in (-1, 0, 1):
            if dr or dk:
                peak &= cells >= np.roll(padded[1 + dr:1 + dr + kept], -dk, axis=1)
    headroom = np.minimum(cells - ordered - offset_range, cells - average - offset_doppler)
    return peak, headroom


def cfar_agrees(model, peak, headroom):
    # Detections of the specification's CFAR in map order against the model's, up to the list capacity
    capacity = (int(model["desc"][5]) >> 8) & 0x1FFF
    expected = np.argwhere(peak & (headroom >= 0))[:capacity]
    return np.array_equal(expected, model["detections"][:, :2])


def octaves_db(units):
    return f"{units / 2048:.3f} octaves, {10 * math.log10(2) * units / 2048:.2f} dB"


def run_model(harness, folder, case):
    command = [harness, f"+case={case}", f"+scenes={folder}", "+verilator+rand+reset+2"]
    result = subprocess.run(command, capture_output=True, text=True)
    lines = result.stdout.strip().splitlines()
    if result.returncode != 0 or not lines or not lines[-1].startswith("PASS"):
        print(result.stdout[-2000:])
        raise SystemExit(f"accuracy: model run of {case} failed")
    return read_model(os.path.join(folder, f"{case}_f0.model"))


# ---------------------------------------------------------------------------
# Float64 chain, the steps of the specification without rounding or saturation


def float_chain(samples, model):
    # samples: [chirp][rx][n] complex; returns [r][k][v]
    chirps = samples.shape[0]
    x = samples - samples.mean(axis=2, keepdims=True)
    x = x * model["rx_cal"][None, :, None] * model["range_window"][None, None, :]
    cube = np.fft.fft(x, axis=2)[:, :, :model["kept"]]
    tx, doppler = model["tx"], model["doppler"]
    cube = cube.reshape(doppler, tx, 16, model["kept"]).reshape(doppler, tx * 16, model["kept"])
    assert chirps == doppler * tx
    cube = cube * model["doppler_window"][:, None, None]
    return np.fft.fft(cube, axis=0).transpose(2, 0, 1)


def interpolate(power, peak):
    length = len(power)
    minus, centre, plus = power[(peak - 1) % length], power[peak], power[(peak + 1) % length]
    den = 2 * (2 * centre - minus - plus)
    return 0.0 if den == 0 else (plus - minus) / den


def signed_bin(index, length):
    return index - length if index >= length // 2 else index


def float_angle(values, cell, model):
    # Angle estimate of one cell's V channel values: azimuth and elevation in signed bins
    r, k = cell
    tx, doppler, azimuth = model["tx"], model["doppler"], model["azimuth"]
    ks = k - doppler if k >= doppler // 2 else k
    slot = np.arange(model["channels"]) // 16
    y = values * np.exp(-2j * np.pi * slot * ks / (tx * doppler)) * model["va_cal"]
    grid = np.zeros((16, azimuth), complex)
    occupied = np.zeros(16, bool)
    for v, entry in enumerate(model["antenna"]):
        if entry & 0x8000:
            row, column = entry & 0xF, ((entry >> 4) & 0x7F) % azimuth
            grid[row, column] += y[v]
            occupied[row] = True
    spectrum = np.fft.fft(grid, axis=1) * occupied[:, None]
    power = (np.abs(spectrum) ** 2).sum(axis=0)
    first = int(np.argmax(power))
    column = np.fft.fft(spectrum[:, first])
    elevation_power = np.abs(column) ** 2
    row = int(np.argmax(elevation_power))
    return (signed_bin(first, azimuth) + interpolate(power, first),
            signed_bin(row, 16) + interpolate(elevation_power, row))


def circular(difference, length):
    return (difference + length / 2) % length - length / 2


# ---------------------------------------------------------------------------
# Runs


def samples_of(quantized):
    return quantized[..., 0].astype(np.float64) + 1j * quantized[..., 1]


def noise_mask(frame, shape):
    # Noise cells: away from every target in range or in Doppler, and off the DC bins
    kept, doppler = shape
    mask = np.ones(shape, bool)
    mask[:3, :] = False
    for t in frame.targets:
        near_r = np.abs(np.arange(kept) - t.range_bin) < 16
        near_k = np.abs(circular(np.arange(doppler) - t.doppler_bin % doppler, doppler)) < 16
        mask &= ~(near_r[:, None] & near_k[None, :])
    return mask


def measure_accuracy(folder, harness, noise):
    print(f"accuracy: {ACCURACY_SCENES} scenes of {ACCURACY_TARGETS} targets in {ACCURACY_REALIZATIONS} noise "
          f"realizations each, N={1 << LOG2_SAMPLES} K={KEPT} T={TX_COUNT} D={1 << LOG2_DOPPLER}, input noise "
          f"{noise} LSB per part")
    print("accuracy: loss = 10 log10((N + E) / N), N the float chain's noise per channel and cell, E the "
          "fixed-point error power at the target cell over its V channels and the realizations")
    os.makedirs(folder, exist_ok=True)
    failures = 0
    losses = []
    angle_errors = []
    floors = []
    map_clamps = []
    map_zero_cells = []
    for s, realizations in enumerate(accuracy_scenes(noise)):
        targets = realizations[0].targets
        noise_sum = 0.0
        error_sum = np.zeros(len(targets))
        signal = np.zeros(len(targets))
        beside_count = np.zeros(len(targets), int)
        worst_angle = [None] * len(targets)
        for n, frame in enumerate(realizations):
            case = f"accuracy-{s * ACCURACY_REALIZATIONS + n}"
            quantized = write_scene(os.path.join(folder, f"{case}_f0.bin"), frame)
            model = run_model(harness, folder, case)
            floating = float_chain(samples_of(quantized), model)
            fixed = model["doppler_out"] / model["gain"]
            error = fixed - floating
            doppler = model["doppler"]
            mask = noise_mask(frame, floating.shape[:2])
            floor = float(np.mean(np.abs(floating[mask]) ** 2))
            noise_sum += floor
            floors.append(floor)

            # Noise in LSB per part of the Doppler output, and of the range cube before the Doppler gain
            output_lsb = math.sqrt(floor / 2) * model["gain"]
            doppler_shift = int((model["desc"][3] >> 22) & 0xF)
            cube_lsb = output_lsb * 2 ** doppler_shift / math.sqrt((model["doppler_window"] ** 2).sum())
            peak = int(np.abs(np.stack([model["doppler_out"].real, model["doppler_out"].imag])).max())
            print(f"accuracy: scene {s}.{n}: saturation events {model['saturation'][0]} + "
                  f"{model['saturation'][1]} + {model['saturation'][2]} (ingest, Doppler, angle), float noise per "
                  f"channel {floor:.4g} ({output_lsb:.2f} LSB per part in the Doppler output, {cube_lsb:.2f} in "
                  f"the range cube), largest Doppler output part {peak}, fixed-point error "
                  f"{float(np.mean(np.abs(error[mask]) ** 2)):.4g} on the noise cells")

            # Map range: the clamp count, the noise cells against the bottom and the targets against the top
            noise_map = model["map"][mask]
            target_map = [int(model["map"][int(t.range_bin), int(t.doppler_bin) % doppler]) for t in targets]
            zero_cells = int(np.count_nonzero(noise_map == 0))
            print(f"accuracy: scene {s}.{n}: MAP_SHIFT {model['map_shift']}, {model['map_clamp']} map clamp events, "
                  f"noise cells lowest {int(noise_map.min())} median {int(np.median(noise_map))} ({zero_cells} at "
                  f"0), target cells {min(target_map)} to {max(target_map)}")
            map_clamps.append(model["map_clamp"])
            map_zero_cells.append(zero_cells)
            if model["map_clamp"] or zero_cells:
                failures += 1
                print(f"accuracy: scene {s}.{n}: map clamped at 65535 or noise cells at 0  MISS")

            if n == 0:
                clean = float_chain(scenes_full.synthesize(frame, noise_free=True), model)
            for i, t in enumerate(targets):
                cell = (int(t.range_bin), int(t.doppler_bin) % doppler)
                if n == 0:
                    signal[i] = float(np.mean(np.abs(clean[cell]) ** 2))
                error_sum[i] += float(np.mean(np.abs(error[cell]) ** 2))
                if t.level >= STRONG_SNR_DB:
                    extra = beside(model["detections"], cell, doppler)
                    beside_count[i] += len(extra)
                    if extra:
                        print(f"accuracy: scene {s}.{n}: detections at {extra} beside the {t.level:.1f} dB target "
                              f"at {cell}  MISS")

                # Angle of the record against the float estimate of the same cell
                records = [rec for rec in model["records"]
                           if rec["range"] == cell[0] and rec["doppler"] == cell[1] and not rec["flags"] & 1]
                if not records:
                    worst_angle[i] = (math.inf, math.inf, None, None)
                    continue
                az, el = float_angle(floating[cell], cell, model)
                d_az = circular(records[0]["azimuth"] - az, model["azimuth"])
                d_el = circular(records[0]["elevation"] - el, 16)
                if worst_angle[i] is None or max(abs(d_az), abs(d_el)) > max(abs(worst_angle[i][0]),
                                                                           abs(worst_angle[i][1])):
                    worst_angle[i] = (d_az, d_el, records[0], (az, el))

        floor = noise_sum / len(realizations)
        for i, t in enumerate(targets):
            snr_float = 10 * math.log10(signal[i] / floor)
            loss = 10 * math.log10((floor + error_sum[i] / len(realizations)) / floor)
            losses.append(loss)
            ok = loss <= LOSS_LIMIT_DB
            line = (f"accuracy: scene {s} target r={int(t.range_bin)} k={int(t.doppler_bin) % 64} level "
                    f"{t.level:5.1f} dB: SNR float {snr_float:6.2f} dB, fixed {snr_float - loss:6.2f} dB, loss "
                    f"{loss:.3f} dB")
            d_az, d_el, record, estimate = worst_angle[i]
            if record is None:
                line += ", not detected in every realization, so no angle"
                ok = False
            else:
                angle_errors.append(max(abs(d_az), abs(d_el)))
                line += (f"; worst realization: azimuth {record['azimuth']:+.3f} float {estimate[0]:+.3f} "
                         f"({d_az:+.3f} bin), elevation {record['elevation']:+.3f} float {estimate[1]:+.3f} "
                         f"({d_el:+.3f} bin)")
                ok = ok and abs(d_az) <= ANGLE_LIMIT_BINS and abs(d_el) <= ANGLE_LIMIT_BINS
            if beside_count[i]:
                ok = False
                line += f"; {beside_count[i]} detections beside it"
            if not ok:
                failures += 1
                line += "  MISS"
            print(line)

    worst_angle_error = max(angle_errors) if angle_errors else math.nan
    print(f"accuracy: input noise {noise} LSB: {len(losses)} targets, worst SNR loss {max(losses):.3f} dB, mean "
          f"{np.mean(losses):.3f} dB (limit {LOSS_LIMIT_DB}), worst angle error {worst_angle_error:.3f} bin "
          f"(limit {ANGLE_LIMIT_BINS}), {sum(map_clamps)} map clamp events, {sum(map_zero_cells)} noise cells at 0, "
          f"{failures} targets or scenes outside")
    return {"noise": noise, "failures": failures, "worst_loss": max(losses), "mean_loss": float(np.mean(losses)),
            "worst_angle": worst_angle_error, "floor": float(np.mean(floors)), "map_clamp": sum(map_clamps)}


def lower_bound(successes, trials):
    # One-sided 95 % Clopper-Pearson lower bound of a rate
    if successes == 0:
        return 0.0
    if successes == trials:
        return 0.05 ** (1 / trials)
    return float(stats.beta.ppf(0.05, successes, trials - successes + 1))


def measure_detection(folder, harness, noise):
    doppler = 1 << LOG2_DOPPLER
    print(f"detection: {DETECTION_SCENES} scenes of {DETECTION_TARGETS} targets at {DETECTION_SNR_DB} dB "
          f"integrated SNR ({per_channel_db(DETECTION_SNR_DB):.2f} dB per channel, V={CHANNELS}), random "
          f"fractional cells and angles, at least 10 range or 8 Doppler bins apart, input noise {noise} LSB per part")

    # Measure the noise floor of a cell and the false alarms on noise-only frames with the same descriptor
    floors = []
    sums = []
    alarms = []
    clamps = 0
    disagreements = 0
    noise_headroom = -math.inf
    for s, frame in enumerate(noise_scenes(noise)):
        case = f"detection-{DETECTION_SCENES + s}"
        quantized = write_scene(os.path.join(folder, f"{case}_f0.bin"), frame)
        model = run_model(harness, folder, case)
        floating = float_chain(samples_of(quantized), model)
        floors.append(float(np.mean(np.abs(floating[3:]) ** 2)))
        sums.append((np.abs(floating[3:]) ** 2).sum(axis=2).ravel())
        alarms.append(len(model["detections"]))
        clamps += model["map_clamp"]
        peak, headroom = cfar_headroom(model)
        noise_headroom = max(noise_headroom, int(headroom[peak].max()))
        if not cfar_agrees(model, peak, headroom):
            disagreements += 1
            print(f"detection: noise frame {s}: model detections differ from the specification's CFAR  MISS")
        cells = model["kept"] * doppler
        where = ", ".join(f"({r}, {k})" for r, k, _ in model["detections"][:8])
        print(f"detection: noise frame {s}: {alarms[-1]} false alarms in {cells} cells"
              + (f" at (range, Doppler) {where}" if alarms[-1] else ""))
    floor = float(np.mean(floors))
    sums = np.concatenate(sums)
    print(f"detection: float noise per channel and cell {floor:.4g}; sum of a cell over the {CHANNELS} channels has "
          f"mean {np.mean(sums):.4g} and standard deviation {np.std(sums):.4g}, {np.std(sums) / floor:.2f} times "
          f"the per-channel floor (sqrt(V) = {math.sqrt(CHANNELS):g})")
    cells_tested = NOISE_FRAMES * KEPT * doppler
    total_alarms = sum(alarms)
    upper = 1 - 0.05 ** (1 / cells_tested) if total_alarms == 0 else \
        float(stats.beta.ppf(0.95, total_alarms + 1, cells_tested - total_alarms))
    print(f"detection: {total_alarms} false alarms in {NOISE_FRAMES} noise-only frames, "
          f"{total_alarms / NOISE_FRAMES:.3f} per frame, {total_alarms / cells_tested:.3g} per cell (one-sided 95 % "
          f"upper bound {upper:.3g} per cell)")

    total = detected = away = 0
    measured = []
    target_headroom = []
    for s, frame in enumerate(detection_scenes(noise)):
        case = f"detection-{s}"
        write_scene(os.path.join(folder, f"{case}_f0.bin"), frame)
        model = run_model(harness, folder, case)
        detections = model["detections"]
        clamps += model["map_clamp"]
        peak, headroom = cfar_headroom(model)
        if not cfar_agrees(model, peak, headroom):
            disagreements += 1
            print(f"detection: scene {s}: model detections differ from the specification's CFAR  MISS")
        best = np.where(peak, headroom, np.iinfo(np.int64).min)

        # Integrated SNR of each target as generated, from the noise-free float chain
        clean = float_chain(scenes_full.synthesize(frame, noise_free=True), model)
        claimed = np.zeros(len(detections), bool)
        misses = []
        for t in frame.targets:
            r, k = round(t.range_bin), round(t.doppler_bin) % doppler
            power = float(np.mean(np.abs(clean[r, k]) ** 2))
            measured.append(10 * math.log10(math.sqrt(CHANNELS) * power / floor))
            near = (np.abs(detections[:, 0] - r) <= 1) & (np.abs(circular(detections[:, 1] - k, doppler)) <= 1)
            rows = slice(max(r - 1, 0), r + 2)
            target_headroom.append(int(best[rows, :][:, [(k - 1) % doppler, k, (k + 1) % doppler]].max()))
            total += 1
            if near.any():
                detected += 1
            else:
                misses.append((t, r, k, measured[-1]))
            close = (np.abs(detections[:, 0] - t.range_bin) <= 2.5) & \
                (np.abs(circular(detections[:, 1] - t.doppler_bin, doppler)) <= 2.5)
            claimed |= close
        away += int((~claimed).sum())
        print(f"detection: scene {s}: {len(frame.targets) - len(misses)} of {len(frame.targets)} detected, "
              f"{int((~claimed).sum())} detections away from every target")
        for t, r, k, snr in misses:
            local = model["map"][max(r - 1, 0):r + 2, :][:, [(k - 1) % doppler, k, (k + 1) % doppler]]
            print(f"detection: scene {s} MISS target at range {t.range_bin:.2f} Doppler {t.doppler_bin:.2f}, "
                  f"integrated SNR {snr:.2f} dB, map around it {local.tolist()}")

    rate = detected / total
    print(f"detection: integrated SNR of the targets against the noise-only floor: mean {np.mean(measured):.2f} dB, "
          f"{min(measured):.2f} to {max(measured):.2f} dB")
    print(f"detection: {clamps} map clamp events over the noise-only and target frames")
    print(f"detection: CFAR headroom over the offsets (2048 map units an octave): highest noise peak "
          f"{noise_headroom} ({octaves_db(noise_headroom)}), weakest target {min(target_headroom)} "
          f"({octaves_db(min(target_headroom))}); {disagreements} frames where the model differs from the "
          f"specification's CFAR")
    print(f"detection: {detected} of {total} targets detected ({100 * rate:.2f} %), one-sided 95 % lower bound "
          f"{100 * lower_bound(detected, total):.2f} % (Clopper-Pearson), {total - detected} missed; {away} "
          f"detections away from every target in {DETECTION_SCENES} frames; required "
          f"{100 * DETECTION_REQUIRED:.0f} % and no false alarm")
    return rate >= DETECTION_REQUIRED and total_alarms == 0 and disagreements == 0


def scenes_of(case):
    # Frames of an RTL case: the first accuracy scene at the noise in its name, the first detection scene, or the
    # strong targets twice, once for each map shift of the case
    if case == "detection-rtl":
        return [detection_scenes(NOISE)[0]]
    if case == "accuracy-rtl":
        return [accuracy_scenes(NOISE)[0][0]]
    if case == "accuracy-rtl-strong":
        return [strong_scene()] * 2
    if case.startswith("accuracy-rtl-noise"):
        return [accuracy_scenes(float(case[len("accuracy-rtl-noise"):]))[0][0]]
    raise SystemExit(f"accuracy: no scene for case {case}")


def main():
    global DETECTION_SNR_DB
    parser = argparse.ArgumentParser(description="Measure accuracy and detection against a float64 chain")
    parser.add_argument("run", choices=["accuracy", "detection", "scene"])
    parser.add_argument("--out", required=True, help="folder for scenes and model results")
    parser.add_argument("--harness", help="top-level testbench binary that writes the model results")
    parser.add_argument("--case", action="append", help="RTL case whose scene to write")
    parser.add_argument("--noise", type=float, nargs="+", default=[NOISE],
                        help="input noise levels in LSB per part")
    parser.add_argument("--min-span", type=float, default=0.0,
                        help="least span of the float noise floor over the noise levels in dB")
    parser.add_argument("--snr", type=float, default=DETECTION_SNR_DB,
                        help="integrated SNR of the detection targets in dB")
    args = parser.parse_args()
    DETECTION_SNR_DB = args.snr
    os.makedirs(args.out, exist_ok=True)

    # Write the scenes of the RTL cases under their own case names
    if args.run == "scene":
        for case in args.case or []:
            for index, frame in enumerate(scenes_of(case)):
                write_scene(os.path.join(args.out, f"{case}_f{index}.bin"), frame)
            print(f"scenes: {case} written")
        return 0
    if not args.harness:
        parser.error("--harness is needed")
    if args.run == "detection":
        ok = measure_detection(args.out, args.harness, args.noise[0])
        print(f"detection: {'PASS' if ok else 'FAIL'}")
        return 0 if ok else 1

    # Run every noise level into its own folder, then check the span of the noise floor
    results = [measure_accuracy(os.path.join(args.out, f"noise{noise:g}"), args.harness, noise)
               for noise in args.noise]
    print("accuracy: noise  floor dB  worst loss dB  mean loss dB  worst angle bin  map clamps  outside")
    for result in results:
        print(f"accuracy: {result['noise']:5g}  {10 * math.log10(result['floor']):8.2f}  "
              f"{result['worst_loss']:13.3f}  {result['mean_loss']:12.3f}  {result['worst_angle']:15.3f}  "
              f"{result['map_clamp']:10d}  {result['failures']:7d}")
    floors = [10 * math.log10(result["floor"]) for result in results]
    span = max(floors) - min(floors)
    print(f"accuracy: noise floor spans {span:.2f} dB over {len(results)} levels (least {args.min_span} dB)")
    ok = all(result["failures"] == 0 for result in results) and span >= args.min_span
    print(f"accuracy: {'PASS' if ok else 'FAIL'}")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
