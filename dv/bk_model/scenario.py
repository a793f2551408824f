"""Scenarios: satellites, codes and impairments, written as fe streams plus truth."""

import json
import re
from dataclasses import asdict, replace
from pathlib import Path

import numpy as np

from .ingress import pack_streams
from .signal import (GOLD_PAIRS, NUM_BANDS, SAMPLE_RATE, Band, Baseline, CodeSpec,
                     Impairments, Satellite, SignalModel, Slip, memory_code)

CHUNK_SAMPLES = 1 << 18

BAND_CARRIERS = (1575.42e6, 1176.45e6)

FULL_CODES = (
    {"rate": 1.023e6, "degree": 10, "length": 1023, "reset_count": 0},
    {"rate": 10.23e6, "degree": 13, "length": 10230, "reset_count": 8190},
)

# Short codes: both bands 635 samples per period, so bits and secondary
# chips fall on period boundaries of both.
SHORT_CODES = (
    {"rate": 4.092e6, "source": "gold", "degree": 7, "length": 127},
    {"rate": 8.184e6, "source": "memory", "length": 254},
)

BITS_PER_PERIODS = 20
SECONDARY_LENGTH = 10


# Stream files

def write_stream_file(path, valid, words):
    """One line per fe_clk: the valid bit, a space, fe_data as eight hex digits."""
    words = np.asarray(words, dtype=np.uint32)
    count = len(words)
    digits = np.frombuffer(b"0123456789abcdef", dtype=np.uint8)
    text = np.empty((count, 11), dtype=np.uint8)
    text[:, 0] = np.where(np.asarray(valid, dtype=bool), ord("1"), ord("0"))
    text[:, 1] = ord(" ")
    for position in range(8):
        nibble = (words >> np.uint32(4 * (7 - position))) & np.uint32(0xF)
        text[:, 2 + position] = digits[nibble]
    text[:, 10] = ord("\n")
    Path(path).write_bytes(text.tobytes())


def read_stream_file(path):
    valid = []
    words = []
    for number, line in enumerate(Path(path).read_text().splitlines(), start=1):
        fields = line.split()
        if len(fields) != 2 or fields[0] not in ("0", "1") or len(fields[1]) != 8:
            raise ValueError(f"{path}:{number}: bad stream line {line!r}")
        valid.append(fields[0] == "1")
        words.append(int(fields[1], 16))
    return np.array(valid, dtype=bool), np.array(words, dtype=np.uint32)


# Argument parsing helpers

def parse_duration(text):
    """Seconds from '50ms', '0.05s', '200us' or a bare number of seconds."""
    match = re.fullmatch(r"\s*([0-9.eE+-]+)\s*(s|ms|us)?\s*", str(text))
    if not match:
        raise ValueError(f"cannot read duration {text!r}")
    scale = {"s": 1.0, "ms": 1e-3, "us": 1e-6, None: 1.0}[match.group(2)]
    return float(match.group(1)) * scale


def parse_slips(items):
    """Slips from 'START:LENGTH:CYCLES[:BAND[:ANTENNA]]', durations as for --blockage.

    An empty BAND means both bands, and ANTENNA defaults to the secondary antenna (1).
    """
    slips = []
    for item in items or ():
        fields = item.split(":")
        if len(fields) not in (3, 4, 5):
            raise ValueError(f"cannot read slip {item!r}")
        bands = (int(fields[3]),) if len(fields) >= 4 and fields[3] else (0, 1)
        antenna = int(fields[4]) if len(fields) == 5 else 1
        if antenna not in (0, 1):
            raise ValueError(f"slip {item!r} names no antenna")
        slips.append(Slip(parse_duration(fields[0]), parse_duration(fields[1]), float(fields[2]), bands, antenna))
    return tuple(slips)


def parse_gaps(text):
    gaps = []
    if text:
        for item in text.split(","):
            start, length = item.split(":")
            gaps.append((int(start), int(length)))
    return tuple(gaps)


# Scenario building

def build(baseline=2.0, yaw_rate=30.0, cn0=45.0, blockage=0.0, blockage_start=0.1,
          seconds=0.25, seed=1, satellites=1, short=False, noise_sigma=2.0, dc=(0.0, 0.0),
          pulse_rate=0.0, pulse_samples=20, pulse_amplitude=40.0, pulse_bands=(1,),
          gaps=(), data=True, secondary=True, if_hz=(1.25e6, -2.5e6), bit_periods=BITS_PER_PERIODS,
          secondary_length=SECONDARY_LENGTH, data_offset=0.0, blockage_bands=(0, 1), slips=(),
          relative_offset=0.0, secondary_offset=0, range_rate=None):
    """A scenario model; data_offset moves the data bit edges by that many band 0 code periods.

    secondary_offset is the secondary chip that the first code period carries. range_rate, in m/s,
    replaces the first satellite's drawn range rate after every draw, so the rest of the scenario
    stays that of the seed.
    """
    rng = np.random.default_rng([seed, 11])
    codes_table = SHORT_CODES if short else FULL_CODES
    bands = tuple(Band(name=f"band{b}", if_hz=if_hz[b], carrier_hz=BAND_CARRIERS[b],
                       code_rate=codes_table[b]["rate"]) for b in range(NUM_BANDS))
    period0 = codes_table[0]["length"] / codes_table[0]["rate"]
    data_rate = 1.0 / (bit_periods * period0)

    code_specs = []
    sats = []
    for number in range(satellites):
        specs = []
        for b in range(NUM_BANDS):
            entry = codes_table[b]
            if entry.get("source", "gold") == "gold":
                degree = entry["degree"]
                taps1, taps2 = GOLD_PAIRS[degree]
                init2 = int(rng.integers(1, 1 << degree))
                specs.append(CodeSpec("gold", entry["length"], degree, taps1, taps2,
                                      (1 << degree) - 1, init2, entry.get("reset_count", 0)))
            else:
                specs.append(CodeSpec("memory", entry["length"],
                                      seed=int(rng.integers(0, 1 << 31))))
        code_specs.append(specs)

        bit_count = int(np.ceil((seconds + 2 * period0) * data_rate)) + 2
        data_bits = (1 - 2 * rng.integers(0, 2, size=bit_count)).astype(np.int8) if data else None
        second = None
        if secondary:
            second = memory_code(secondary_length, int(rng.integers(0, 1 << 31)))
        sats.append(Satellite(
            azimuth_deg=float(rng.uniform(0.0, 360.0)),
            elevation_deg=float(rng.uniform(15.0, 75.0)),
            range_rate=float(rng.uniform(-800.0, 800.0)),
            range_accel=float(rng.uniform(-0.5, 0.5)),
            transmit_offset=float(rng.uniform(0.0, period0)),
            carrier_phase0=tuple(float(v) for v in rng.uniform(0.0, 1.0, size=NUM_BANDS)),
            codes=tuple(spec.chips() for spec in specs),
            cn0=cn0,
            data_bits=data_bits,
            data_rate=data_rate,
            secondary=(None, second),
            data_offset=data_offset * period0,
            secondary_offset=secondary_offset,
        ))

    if range_rate is not None:
        sats[0] = replace(sats[0], range_rate=float(range_rate))

    impairments = Impairments(
        noise_sigma=noise_sigma,
        dc_offset=(tuple(dc),) * 4,
        blockage_start=blockage_start,
        blockage_length=blockage,
        pulse_rate=pulse_rate,
        pulse_samples=pulse_samples,
        pulse_amplitude=pulse_amplitude,
        pulse_bands=tuple(pulse_bands),
        gaps=tuple(gaps),
        blockage_bands=tuple(blockage_bands),
        slips=tuple(slips),
        relative_offset=relative_offset,
    )
    model = SignalModel(bands=bands, satellites=sats,
                        baseline=Baseline(length=baseline, yaw_rate_dps=yaw_rate,
                                          heading0_deg=float(rng.uniform(0.0, 360.0))),
                        impairments=impairments, seed=seed)
    return model, code_specs


def generate(model, total):
    iq = np.empty((4, total, 2), dtype=np.int8)
    for start in range(0, total, CHUNK_SAMPLES):
        count = min(CHUNK_SAMPLES, total - start)
        iq[:, start:start + count, :] = model.samples(start, count, total)
    return iq, model.valid(0, total)


def describe(model, code_specs, total, truth_step, short):
    sats = []
    for satellite, specs in zip(model.satellites, code_specs):
        secondary = [None if s is None else [int(c) for c in s] for s in satellite.secondary]
        sats.append({
            "azimuth_deg": satellite.azimuth_deg,
            "elevation_deg": satellite.elevation_deg,
            "range_rate": satellite.range_rate,
            "range_accel": satellite.range_accel,
            "transmit_offset": satellite.transmit_offset,
            "carrier_phase0": list(satellite.carrier_phase0),
            "cn0": satellite.cn0,
            "data_rate": satellite.data_rate,
            "data_offset": satellite.data_offset,
            "data_bits": None if satellite.data_bits is None else [int(b) for b in satellite.data_bits],
            "codes": [asdict(spec) for spec in specs],
            "secondary": secondary,
            "secondary_offset": satellite.secondary_offset,
        })
    return {
        "sample_rate": model.sample_rate,
        "samples": total,
        "truth_step": truth_step,
        "short": short,
        "seed": model.seed,
        "bands": [asdict(band) | {"wavelength": band.wavelength} for band in model.bands],
        "baseline": asdict(model.baseline),
        "impairments": asdict(model.impairments),
        "pulses": model.pulse_windows(total),
        "satellites": sats,
    }


def write(model, code_specs, out_dir, seconds, truth_step=None, short=False):
    out = Path(out_dir)
    out.mkdir(parents=True, exist_ok=True)
    total = int(round(seconds * model.sample_rate))
    if truth_step is None:
        period0 = len(model.satellites[0].codes[0]) / model.bands[0].code_rate
        truth_step = int(round(period0 * model.sample_rate)) if short else int(SAMPLE_RATE / 1000)

    iq, valid = generate(model, total)
    write_stream_file(out / "fe.hex", valid, pack_streams(iq))
    np.savez_compressed(out / "streams.npz", iq=iq, valid=valid)

    truth = model.truth(np.arange(0, total, truth_step))
    np.savez_compressed(out / "truth.npz", **truth)

    meta = describe(model, code_specs, total, truth_step, short)
    (out / "scenario.json").write_text(json.dumps(meta, indent=1, default=_json_default) + "\n")
    return out


def _json_default(value):
    if isinstance(value, np.ndarray):
        return value.tolist()
    if isinstance(value, np.generic):
        return value.item()
    raise TypeError(f"cannot write {type(value).__name__}")
