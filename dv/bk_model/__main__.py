"""Command line of the model: python -m bk_model scenario ..."""

import argparse
import sys

from . import cn0, scenario


def scenario_command(args):
    model, code_specs = scenario.build(
        baseline=args.baseline,
        yaw_rate=args.yaw_rate,
        cn0=args.cn0,
        blockage=scenario.parse_duration(args.blockage),
        blockage_start=scenario.parse_duration(args.blockage_start),
        seconds=scenario.parse_duration(args.seconds),
        seed=args.seed,
        satellites=args.satellites,
        short=args.short,
        noise_sigma=args.noise_sigma,
        dc=tuple(float(v) for v in args.dc.split(",")),
        pulse_rate=args.pulse_rate,
        pulse_samples=args.pulse_samples,
        pulse_amplitude=args.pulse_amplitude,
        pulse_bands=tuple(int(b) for b in args.pulse_bands.split(",")),
        gaps=scenario.parse_gaps(args.gaps),
        data=not args.no_data,
        secondary=not args.no_secondary,
        if_hz=(args.if0, args.if1),
        bit_periods=args.bit_periods,
        secondary_length=args.secondary_length,
        data_offset=args.data_offset,
        blockage_bands=tuple(int(b) for b in args.blockage_bands.split(",")),
        slips=scenario.parse_slips(args.slip),
        relative_offset=args.relative_offset,
        secondary_offset=args.secondary_offset,
        range_rate=args.range_rate,
    )
    out = scenario.write(model, code_specs, args.out, scenario.parse_duration(args.seconds),
                         truth_step=args.truth_step, short=args.short)
    print(f"wrote {out}")
    return 0


def cn0_table_command(args):
    with open(args.out, "w", encoding="utf-8") as out:
        out.write(cn0.package_text())
    print(f"wrote {args.out}")
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python -m bk_model")
    commands = parser.add_subparsers(dest="command", required=True)

    cmd = commands.add_parser("scenario", help="write four IF streams and truth")
    cmd.add_argument("--baseline", type=float, default=2.0, help="baseline length in m")
    cmd.add_argument("--yaw-rate", type=float, default=30.0, help="degrees per second")
    cmd.add_argument("--cn0", type=float, default=45.0, help="dB-Hz, every satellite")
    cmd.add_argument("--blockage", default="0", help="secondary-antenna blockage, e.g. 50ms")
    cmd.add_argument("--blockage-start", default="100ms")
    cmd.add_argument("--seconds", default="0.25")
    cmd.add_argument("--seed", type=int, default=1)
    cmd.add_argument("--satellites", type=int, default=1)
    cmd.add_argument("--short", action="store_true", help="short codes for top-level tests")
    cmd.add_argument("--out", default="build/scenario")
    cmd.add_argument("--truth-step", type=int, default=None, help="samples between truth rows")
    cmd.add_argument("--noise-sigma", type=float, default=2.0, help="LSB per component")
    cmd.add_argument("--dc", default="0,0", help="I,Q offset in LSB on every stream")
    cmd.add_argument("--pulse-rate", type=float, default=0.0, help="pulses per second")
    cmd.add_argument("--pulse-samples", type=int, default=20)
    cmd.add_argument("--pulse-amplitude", type=float, default=40.0, help="LSB")
    cmd.add_argument("--pulse-bands", default="1")
    cmd.add_argument("--gaps", default="", help="fe_valid low, START:LENGTH,... in samples")
    cmd.add_argument("--no-data", action="store_true")
    cmd.add_argument("--no-secondary", action="store_true")
    cmd.add_argument("--if0", type=float, default=1.25e6, help="band 0 IF in Hz")
    cmd.add_argument("--if1", type=float, default=-2.5e6, help="band 1 IF in Hz")
    cmd.add_argument("--bit-periods", type=int, default=scenario.BITS_PER_PERIODS,
                     help="band 0 code periods per data bit")
    cmd.add_argument("--secondary-length", type=int, default=scenario.SECONDARY_LENGTH,
                     help="chips of the band 1 secondary code")
    cmd.add_argument("--data-offset", type=float, default=0.0,
                     help="data bit edges moved by this many band 0 code periods")
    cmd.add_argument("--blockage-bands", default="0,1", help="bands that the blockage removes")
    cmd.add_argument("--slip", action="append", default=[],
                     help="carrier phase ramp START:LENGTH:CYCLES[:BAND[:ANTENNA]], antenna 1 unless named, "
                          "repeatable")
    cmd.add_argument("--secondary-offset", type=int, default=0,
                     help="secondary chip of the first code period")
    cmd.add_argument("--relative-offset", type=float, default=0.0,
                     help="cycles added to the secondary antenna's carrier on every band")
    cmd.add_argument("--range-rate", type=float, default=None,
                     help="m/s, replaces the first satellite's drawn range rate")
    cmd.set_defaults(handler=scenario_command)

    cmd = commands.add_parser("cn0-table", help="write the C/N0 correction package")
    cmd.add_argument("--out", default="rtl/bk_lock_cn0_pkg.sv")
    cmd.set_defaults(handler=cn0_table_command)

    args = parser.parse_args(argv)
    return args.handler(args)


if __name__ == "__main__":
    sys.exit(main())
