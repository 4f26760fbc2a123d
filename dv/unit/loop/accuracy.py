#!/usr/bin/env python3
"""Monte Carlo accuracy of the track loop against the PLL and DLL noise expressions.

C/N0 is drawn uniformly over the range for each run and the results are
binned, as in "Simplified AltBOC Receiver Performance Analysis" (section 3.1,
Monte Carlo Simulation Aspects).  Each run tracks the same signal and noise
twice on ideal correlator sums: with the fixed-point loop (the reference
model's, which the testbench holds the design to bit for bit) and with a
floating-point loop of the same gains.  The expected jitter is that of "A
Software Receiver for GPS-IIF L5 Signal" (Signal tracking performance):

  PLL   sigma^2 = Bn / (C/N0) (1 + Bp / (2 C/N0))               rad^2
  DLL   sigma^2 = Bn D / (2 C/N0) (1 + Bp / (C/N0))            chip^2

with Bp = 1/T.  The pilot carries half the total C/N0.  The code
discriminator adds the data prompt of the interval's last 10 ms to the
pilot's 20 ms, so the DLL figure is that expression's derivation carried
out for the two parts (it reduces to the expression for one component).
"""

import argparse
import math
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))

import gains  # noqa: E402
import loopref  # noqa: E402
from dumps import CorrelatorSource, s32  # noqa: E402
from floatloop import FloatLoop  # noqa: E402
from loop_stim import flags, rate_words  # noqa: E402

REPOSITORY = Path(__file__).resolve().parents[3]
NOMINAL = 0x4000_0000
INTERVAL = 0.02
PERIODS = 20
PLL_BANDWIDTH = 10.0
DLL_BANDWIDTH = 1.0
SPACING_CHIPS = 1.0
THEORY_TOLERANCE = 0.20
FLOAT_TOLERANCE = 0.05


def pll_variance(cn0):
    pilot = 10 ** (cn0 / 10) / 2
    return PLL_BANDWIDTH / pilot * (1 + 1 / (2 * INTERVAL * pilot))


def dll_variance(cn0):
    pilot = 10 ** (cn0 / 10) / 2
    parts = ((pilot, INTERVAL), (pilot, INTERVAL / 2))
    noise = sum(SPACING_CHIPS * t * t * (c * t + 1) for c, t in parts)
    slope = sum(c * t * t for c, t in parts)
    return 2 * DLL_BANDWIDTH * INTERVAL * noise / (4 * slope * slope)


def coefficients():
    kp, ki = gains.carrier_gains(PLL_BANDWIDTH, PERIODS, INTERVAL / PERIODS)
    c0, c1 = gains.carrier_coefficients(kp, ki, INTERVAL)
    k0 = gains.code_coefficient(gains.code_gain(DLL_BANDWIDTH, PERIODS, INTERVAL / PERIODS))
    return c0, c1, k0


def run(cn0, seed, jobs, settle, coefs):
    c0, c1, k0 = coefs
    rng = random.Random(seed)
    doppler = rng.uniform(-4000, 4000)
    carrier, code = rate_words(doppler + rng.uniform(-2, 2))
    code_error = rng.uniform(-0.05, 0.05)
    phase_error = rng.uniform(-0.05, 0.05)

    channel = loopref.ChannelLoop()
    for index, value in enumerate((c0, c1, 0, k0, 0, 0)):
        channel.write(loopref.CARRIER_COEF0 + 4 * index, value & 0xFFFF_FFFF)
    job_flags = flags(0)
    channel.job(loopref.INIT, 1, job_flags, None, None, carrier, code, NOMINAL)
    fixed_source = CorrelatorSource(cn0, doppler, carrier, code, code_error, phase_error,
                                    seed=seed)
    floating = FloatLoop(c0, c1, k0, NOMINAL, carrier, code)
    float_source = CorrelatorSource(cn0, doppler, carrier, code, code_error, phase_error,
                                    seed=seed)
    errors = {"fixed": ([], []), "float": ([], [])}
    slips = {"fixed": 0, "float": 0}
    last = {"fixed": 0, "float": 0}
    for job in range(jobs):
        interval = fixed_source.track(PERIODS)
        outcome = channel.job(loopref.TRACK, 1, job_flags, interval.sums, None, 0, 0, NOMINAL)
        fixed_source.set_pending(s32(outcome.carrier), outcome.code)
        float_interval = float_source.track(PERIODS)
        float_source.set_pending(*floating.job(float_interval.sums))
        for name, sample in (("fixed", interval), ("float", float_interval)):
            cycles = round(sample.phase_error)
            if job >= settle:
                if cycles != last[name]:
                    slips[name] += 1
                errors[name][0].append(2 * math.pi * (sample.phase_error - cycles))
                errors[name][1].append(sample.code_error)
            last[name] = cycles
    return errors, slips


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--runs", type=int, default=80)
    parser.add_argument("--seconds", type=float, default=20.0, help="measured per run")
    parser.add_argument("--settle", type=float, default=3.0, help="seconds left out")
    parser.add_argument("--low", type=float, default=25.0)
    parser.add_argument("--high", type=float, default=40.0)
    parser.add_argument("--bins", type=int, default=5)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", type=Path,
                        default=REPOSITORY / "build" / "loop_accuracy" / "accuracy.rst")
    arguments = parser.parse_args()

    coefs = coefficients()
    settle = int(round(arguments.settle / INTERVAL))
    jobs = settle + int(round(arguments.seconds / INTERVAL))
    draw = random.Random(arguments.seed)
    width = (arguments.high - arguments.low) / arguments.bins
    bins = [{"runs": 0, "cn0": 0.0, "pll": 0.0, "dll": 0.0, "slips": 0,
             "fixed": [0.0, 0.0, 0], "float": [0.0, 0.0, 0]} for _ in range(arguments.bins)]
    for index in range(arguments.runs):
        cn0 = draw.uniform(arguments.low, arguments.high)
        errors, slips = run(cn0, arguments.seed * 1000003 + index, jobs, settle, coefs)
        target = bins[min(arguments.bins - 1, int((cn0 - arguments.low) / width))]
        count = len(errors["fixed"][0])
        target["runs"] += 1
        target["cn0"] += cn0
        target["pll"] += pll_variance(cn0) * count
        target["dll"] += dll_variance(cn0) * count
        target["slips"] += slips["fixed"]
        for name in ("fixed", "float"):
            target[name][0] += sum(e * e for e in errors[name][0])
            target[name][1] += sum(e * e for e in errors[name][1])
            target[name][2] += count
        print("run %d: C/N0 %.2f dB-Hz, slips %d" % (index, cn0, slips["fixed"]), flush=True)

    header = ("C/N0 bin", "runs", "phase fixed", "phase float", "phase doc",
              "code fixed", "code float", "code doc", "slips", "result")
    rows = []
    failures = 0
    for index, entry in enumerate(bins):
        low = arguments.low + index * width
        label = "%.0f to %.0f" % (low, low + width)
        if not entry["runs"]:
            rows.append((label, "0", "", "", "", "", "", "", "", "FAIL (empty)"))
            failures += 1
            continue
        count = entry["fixed"][2]
        phase = [math.sqrt(entry[n][0] / entry[n][2]) for n in ("fixed", "float")]
        code = [math.sqrt(entry[n][1] / entry[n][2]) for n in ("fixed", "float")]
        phase_doc = math.sqrt(entry["pll"] / count)
        code_doc = math.sqrt(entry["dll"] / count)
        good = (abs(phase[0] / phase_doc - 1) <= THEORY_TOLERANCE
                and abs(code[0] / code_doc - 1) <= THEORY_TOLERANCE
                and abs(phase[0] / phase[1] - 1) <= FLOAT_TOLERANCE
                and abs(code[0] / code[1] - 1) <= FLOAT_TOLERANCE)
        failures += not good
        rows.append((label, str(entry["runs"]), "%.4f" % phase[0], "%.4f" % phase[1],
                     "%.4f" % phase_doc, "%.5f" % code[0], "%.5f" % code[1],
                     "%.5f" % code_doc, str(entry["slips"]), "pass" if good else "FAIL"))

    widths = [max(len(h), *(len(r[k]) for r in rows)) for k, h in enumerate(header)]
    rule = "  ".join("=" * w for w in widths)
    lines = ["Loop accuracy", "=============", "",
             "%d runs, C/N0 uniform in %.0f to %.0f dB-Hz, %.0f s measured after %.0f s, "
             "T = 20 ms, PLL %.0f Hz, DLL %.0f Hz, spacing 1 chip, seed %d." %
             (arguments.runs, arguments.low, arguments.high, arguments.seconds,
              arguments.settle, PLL_BANDWIDTH, DLL_BANDWIDTH, arguments.seed),
             "RMS pilot phase error in rad and code error in chips.  Limits: within 20 % "
             "of the expression and 5 % of the floating-point loop.",
             "Coefficients c0 %d, c1 %d, k0 %d." % coefs, "", rule,
             "  ".join(h.ljust(w) for h, w in zip(header, widths)), rule]
    lines += ["  ".join(c.ljust(w) for c, w in zip(row, widths)) for row in rows]
    lines += [rule, ""]
    arguments.out.parent.mkdir(parents=True, exist_ok=True)
    arguments.out.write_text("\n".join(lines))
    print("\n".join(lines))
    print("%s loop accuracy" % ("PASS" if failures == 0 else "FAIL"))
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
