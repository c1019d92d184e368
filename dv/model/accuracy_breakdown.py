import argparse
import json
import sys
from concurrent.futures import ProcessPoolExecutor, as_completed
from dataclasses import replace
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from mtmodel.accuracy import (CORRELATION, MODE_NAMES, REFERENCE_SCALE, CandidateDecoder,  # noqa: E402
                              QuantizedDecoder, draw_sectors, fixed_channel_metrics, fixed_sector, setup)
from mtmodel.code import get_code  # noqa: E402
from mtmodel.float_ref import float_channel_metrics, float_decode, float_detect_cached, float_turbo  # noqa: E402
from mtmodel.params import MODE_JOINT, MODE_READER0  # noqa: E402
from mtmodel.sector import GOOD  # noqa: E402

MODES = {"reader0": MODE_READER0, "joint": MODE_JOINT}
GROUP = 16


def parse_variant(text):
    """kind, then name=value settings, as in 'quantized offset=2' or 'fixed budget=20'."""
    kind, *pairs = text.split()
    settings = {}
    for pair in pairs:
        name, value = pair.split("=")
        if name == "passes":
            settings[name] = [int(v) for v in value.split("-")]
        else:
            settings[name] = float(value) if "." in value else int(value)
    return kind, settings


def candidate(settings):
    """The model's decoder with the candidate settings of a variant, or None for decode itself."""
    names = dict(late="late_offset", switch="switch", escale="escale", hold="hold_offset", keep="keep",
                 close="close_offset", gap="gap", second="second_offset")
    chosen = {names[k]: v for k, v in settings.items() if k in names}
    return CandidateDecoder(**chosen) if chosen else None


def turbo_settings(settings, registers):
    return dict(pass_cap=settings.get("pass_cap", registers.pass_cap),
                iter_cap=settings.get("iter_cap", registers.iter_cap),
                budget=settings.get("budget", registers.budget))


def float_variant(kind, settings, channel, first, base, scale, code):
    loop = turbo_settings(settings, base.registers)
    keep = bool(settings.get("keep", 0))
    if kind == "reference" and keep:
        decoder = lambda x, budget, final, kept: float_decode(x, budget, code, messages=kept)  # noqa: E731
    elif kind == "reference":
        decoder = lambda x, budget, final: float_decode(x, budget, code)  # noqa: E731
    elif kind == "min-sum":
        rule = dict(offset=settings["offset"], close=settings.get("close"), gap=settings.get("gap", 0.0),
                    second=settings.get("second"))
        decoder = lambda x, budget, final: float_decode(x, budget, code, **rule)  # noqa: E731
    elif kind == "quantized":
        lsb = base.fixed_point_scale / scale * settings.get("step", 1.0)
        decoder = QuantizedDecoder(lsb, settings["offset"], code, candidate(settings))
    else:
        raise ValueError(f"unknown variant {kind}")
    results = float_turbo(channel, decoder, log_map=False, windows=True, llr_scale=scale, first=first, keep=keep,
                          code=code, **loop)
    return [(not r.good, r.passes, r.iterations) for r in results]


def fixed_variant(settings, sectors, base, metrics, code):
    names = ("offset", "oscale", "ashift", "pass_cap", "iter_cap", "budget")
    fields = {k: v for k, v in settings.items() if k in names}

    # a code-B sector decodes with OFFSET_B, so the variant's offset goes to both fields
    if code.name == "B" and "offset" in fields:
        fields["offset_b"] = fields["offset"]
    registers = replace(base.registers, **fields)
    flags = []
    for index, dataword in enumerate(sectors.datawords):
        key = (registers.dshift, registers.dshift1)
        if key not in metrics[index]:
            metrics[index][key] = fixed_channel_metrics(sectors, index, registers)
        status, word, passes, iterations = fixed_sector(metrics[index][key], registers, code, candidate(settings),
                                                        settings.get("passes"))
        flags.append((not (status == GOOD and word == dataword), passes, iterations))
    return flags


def run_group(mode, snr, seeds, correlation, variants, code="A"):
    code = get_code(code)
    sectors = draw_sectors(mode, snr, seeds, correlation, code)
    base = setup(mode, snr, correlation)
    scale = REFERENCE_SCALE[mode]
    out = {}

    if any(parse_variant(v)[0] != "fixed" for v in variants):
        reader1 = (sectors.samples1, sectors.erased1, base.reference[1]) if mode == MODE_JOINT else ()
        channel = float_channel_metrics(sectors.samples, sectors.erased, base.reference[0], *reader1)
        first = float_detect_cached(channel, np.zeros((len(seeds), channel.shape[1])), log_map=False, windows=True)
    metrics = [{} for _ in seeds]
    for text in variants:
        kind, settings = parse_variant(text)
        if kind == "fixed":
            out[text] = fixed_variant(settings, sectors, base, metrics, code)
        else:
            out[text] = float_variant(kind, settings, channel, first, base, scale, code)
    return snr, seeds, out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--mode", choices=MODES, required=True)
    parser.add_argument("--snrs", required=True, help="comma-separated SNRs in dB")
    parser.add_argument("--count", type=int, default=200)
    parser.add_argument("--first-seed", type=int, required=True)
    parser.add_argument("--correlation", type=float, default=CORRELATION)
    parser.add_argument("--variant", action="append", required=True,
                        help="reference, min-sum offset=R, quantized offset=N [step=F] or fixed, each with optional "
                             "name=value settings: budget, late, switch, escale, hold, close, gap, second, passes and "
                             "register fields")
    parser.add_argument("--code", choices=("A", "B"), default="A")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--out", required=True, help="file to append one JSON line a group of sectors to")
    args = parser.parse_args()

    mode = MODES[args.mode]
    seeds = list(range(args.first_seed, args.first_seed + 7 * args.count, 7))
    snrs = [float(s) for s in args.snrs.split(",")]
    tasks = [(snr, seeds[i:i + GROUP]) for snr in snrs for i in range(0, len(seeds), GROUP)]
    with ProcessPoolExecutor(args.jobs) as pool, open(args.out, "a") as out:
        futures = [pool.submit(run_group, mode, snr, chunk, args.correlation, args.variant, args.code)
                   for snr, chunk in tasks]
        for future in as_completed(futures):
            snr, chunk, flags = future.result()
            record = dict(mode=MODE_NAMES[mode], code=args.code, snr=snr, seeds=chunk, flags=flags)
            out.write(json.dumps(record) + "\n")
            out.flush()
            failed = {name: sum(f[0] for f in values) for name, values in flags.items()}
            print(f"{snr:.3f} dB, seeds {chunk[0]} to {chunk[-1]}: {failed}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
