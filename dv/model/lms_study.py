import argparse
import json
import sys
from concurrent.futures import ProcessPoolExecutor
from dataclasses import dataclass, replace
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

from mtmodel.channel import (READER1_TARGET, ChannelModel, TwoReaderChannel, fit_predictors,  # noqa: E402
                             fit_two_reader_predictors, pick_registers, pick_two_reader_registers)
from mtmodel.code import PAYLOAD_BYTES, default_code  # noqa: E402
from mtmodel.lms import INFO_BITS, LMS_FRAC, NP_SETS, Adaptation  # noqa: E402
from mtmodel.params import MODE_JOINT  # noqa: E402
from mtmodel.sector import GOOD, run_sector  # noqa: E402

# use-case-1 SNR of each mode, as in the stream tests
SNR = {"reader0": 9.25, "joint": 6.25}
CORRELATION = 0.5
LINE_RATE_DELAY = 3
TARGET = 24
ZERO = tuple((0, 0) for _ in range(NP_SETS))


@dataclass(frozen=True)
class Noise:
    jitter: float
    snr_db: float


def make_channel(mode, noise, seed):
    if mode == "reader0":
        return ChannelModel(snr_db=noise.snr_db, jitter=noise.jitter, seed=seed)
    return TwoReaderChannel(target1=READER1_TARGET, snr_db=noise.snr_db, jitter=noise.jitter,
                            correlation=CORRELATION, seed=seed)


def fitted(mode, channel):
    """Quantized least-squares fit of each trained reader."""
    if mode == "reader0":
        return (tuple(map(tuple, fit_predictors(channel).quantized)),)
    return tuple(tuple(map(tuple, fit.quantized)) for fit in fit_two_reader_predictors(channel))


def registers(mode, channel):
    if mode == "reader0":
        return pick_registers(channel)
    return pick_two_reader_registers(channel, mode=MODE_JOINT)


class Stream:
    """Sectors of one channel drawn in order, the noise changing at sector switch, with cached detections."""

    def __init__(self, mode, seed, start, changed, switch):
        self.mode = mode
        self.readers = (0,) if mode == "reader0" else (0, 1)
        self.mask = sum(1 << r for r in self.readers)
        self.code = default_code()
        self.channel = make_channel(mode, start, seed)
        self.references = [fitted(mode, self.channel)]
        self.base = registers(mode, self.channel)
        if mode == "reader0":
            self.taps = (self.channel.integer_taps,)
        else:
            self.taps = tuple(reader.integer_taps for reader in self.channel.readers)
        self.changed = changed
        self.switch = switch
        self.payloads = np.random.default_rng(seed + 1)
        self.sectors = []
        self.detections = {}

    def sector(self, index):
        while len(self.sectors) <= index:
            if len(self.sectors) == self.switch:
                self.channel.change_noise(snr_db=self.changed.snr_db, jitter=self.changed.jitter)
                self.references.append(fitted(self.mode, self.channel))
            payload = self.payloads.integers(0, 256, PAYLOAD_BYTES, dtype=np.uint8).tobytes()
            bits = self.code.encode_payload(payload)[0]
            drawn = self.channel.make_samples(bits)
            if self.mode == "reader0":
                samples, erased = (drawn[0],), (drawn[1],)
            else:
                samples, erased = (drawn[0], drawn[2]), (drawn[1], drawn[3])
            self.sectors.append((bits, samples, erased))
        return self.sectors[index]

    def predictors_of(self, params):
        if self.mode == "reader0":
            return (tuple(map(tuple, params.np)),)
        return tuple(map(tuple, params.np)), tuple(map(tuple, params.np1))

    def detect(self, index, predictors):
        """Status, passes, iterations and the decoded bits, None where they equal the written bits."""
        key = (index, predictors)
        if key not in self.detections:
            bits, samples, erased = self.sector(index)
            p = replace(self.base, np=[list(c) for c in predictors[0]])
            extra = {}
            if self.mode != "reader0":
                p = replace(p, np1=[list(c) for c in predictors[1]])
                extra = dict(samples1=samples[1], erased1=erased[1])
            result = run_sector(samples[0], erased[0], p, code=self.code, **extra)
            hard = result.invocations[-1].hard[:INFO_BITS]
            decoded = None if np.array_equal(hard, bits[:INFO_BITS]) else hard.copy()
            self.detections[key] = (result.status, result.passes, result.iterations, decoded)
        return self.detections[key]


def closed_loop(stream, frac, mu, delay, sectors):
    """Published predictors and states after every trained sector, and the load of every sector, from all-zero
    predictors."""
    adaptation = Adaptation(frac)
    current = tuple(ZERO for _ in stream.readers)
    waiting = []
    trained = []
    load = []
    wrong_bits = 0
    for index in range(sectors):
        while waiting and waiting[0][0] <= index:
            current = waiting.pop(0)[1]
        status, passes, iterations, decoded = stream.detect(index, current)
        load.append((status, passes, iterations))
        if status != GOOD:
            continue
        bits, samples, erased = stream.sector(index)
        if decoded is not None:
            wrong_bits += 1
            bits = decoded
        adaptation.train(samples, erased, bits, stream.taps, stream.mask, mu)
        published = adaptation.land()
        published = tuple(tuple(published[r]) for r in stream.readers)

        # at line rate the update reaches the detector only after delay more sectors have started
        waiting.append((index + 1 + delay, published))
        trained.append((index, published, [adaptation.states[r] for r in stream.readers]))
    return trained, load, wrong_bits


def settling(values, reference):
    """Trained sectors until every coefficient is within 1 LSB of the reference for good, None if never."""
    distance = np.abs(np.asarray(values) - np.asarray(reference)[None]).reshape(len(values), -1).max(axis=1)
    if distance[-1] > 1:
        return None
    outside = np.nonzero(distance > 1)[0]
    return int(outside[-1]) + 1 if len(outside) else 0


def swing(values):
    """Largest peak-to-peak range of one coefficient."""
    values = np.asarray(values).reshape(len(values), -1)
    return int((values.max(axis=0) - values.min(axis=0)).max())


def phases(stream, trained):
    """Settling, and the swing once the target's sectors have trained, from all-zero predictors and after the
    noise change."""
    start = tuple(ZERO for _ in stream.readers)
    first = [start] + [published for index, published, _ in trained if index < stream.switch]
    second = [first[-1]] + [published for index, published, _ in trained if index >= stream.switch]
    out = {}
    for name, values, reference in (("converge", first, stream.references[0]),
                                    ("track", second, stream.references[1])):
        settled = settling(values, reference)
        out[name] = settled
        out[name + "_trained"] = len(values) - 1
        out[name + "_swing"] = swing(values[TARGET:]) if len(values) > TARGET + 1 else None
    return out


def sweep(mode, seed, start, changed, switch, sectors, configs):
    stream = Stream(mode, seed, start, changed, switch)
    rows = []
    for frac, mu, delay in configs:
        trained, load, wrong_bits = closed_loop(stream, frac, mu, delay, sectors)
        row = dict(mode=mode, seed=seed, frac=frac, mu=mu, delay=delay,
                   not_good=sum(status != GOOD for status, _, _ in load), wrong_bits=wrong_bits)
        row.update(phases(stream, trained))
        rows.append(row)
    return rows, stream.references


def load_figures(mode, seed, noise, count, frac, mus, warmup):
    """Passes and iterations with all-zero, adapted and fitted predictors on the same sectors, and the swing of
    the adapted ones over those sectors."""
    stream = Stream(mode, seed, noise, noise, warmup + count)
    figures = {}
    swings = {}
    spreads = {}
    for mu in mus:
        trained, load, _ = closed_loop(stream, frac, mu, LINE_RATE_DELAY, warmup + count)
        name = f"adapted, MU {mu}"
        figures[name] = load[warmup:]
        swings[name] = swing([published for index, published, _ in trained if index >= warmup])

        # largest standard deviation of an unrounded coefficient, in LSB
        states = np.array([state for index, _, state in trained if index >= warmup]) / (1 << frac)
        spreads[name] = float(states.reshape(len(states), -1).std(axis=0).max())
    for name, predictors in (("all-zero", tuple(ZERO for _ in stream.readers)),
                             ("fitted", stream.predictors_of(stream.base))):
        figures[name] = [stream.detect(index, predictors)[:3] for index in range(warmup, warmup + count)]
    return {name: dict(not_good=sum(r[0] != GOOD for r in rows), passes=[r[1] for r in rows],
                       iterations=[r[2] for r in rows], swing=swings.get(name), spread=spreads.get(name))
            for name, rows in figures.items()}


def print_load(results):
    """Means of every set of predictors, with standard errors, the latter of the difference from the fitted
    predictors on the same sectors."""
    def joined(name, key):
        return np.concatenate([r[name][key] for r in results]).astype(float)

    def error(values):
        return values.std(ddof=1) / np.sqrt(len(values))

    fitted_passes, fitted_iterations = joined("fitted", "passes"), joined("fitted", "iterations")
    print("predictors        sectors  not_good  passes  iterations  error  passes-fitted  error  "
          "iterations-fitted  error  swing  spread")
    for name in results[0]:
        passes, iterations = joined(name, "passes"), joined(name, "iterations")
        not_good = sum(r[name]["not_good"] for r in results)
        swings = [r[name]["swing"] for r in results if r[name]["swing"] is not None]
        spreads = [r[name]["spread"] for r in results if r[name]["spread"] is not None]
        extra = passes - fitted_passes, iterations - fitted_iterations
        print(f"{name:16s}  {len(passes):7d}  {not_good:8d}  {passes.mean():6.3f}  {iterations.mean():10.3f}  "
              f"{error(iterations):5.3f}  {extra[0].mean():+13.4f}  {error(extra[0]):5.4f}  "
              f"{extra[1].mean():+17.4f}  {error(extra[1]):5.4f}  {_text(max(swings)) if swings else '':>5s}  "
              f"{f'{max(spreads):.3f}' if spreads else '':>6s}")


def parse_list(text, kind=int):
    return [kind(v) for v in text.split(",") if v]


def _worst(values):
    return None if any(v is None for v in values) else max(values)


def _text(value):
    return "never" if value is None else str(value)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--mode", choices=SNR, default="reader0")
    parser.add_argument("--seeds", default="1", help="comma-separated stream seeds")
    parser.add_argument("--jitter", type=float, default=0.1, help="jitter from all-zero predictors")
    parser.add_argument("--track-jitter", type=float, default=0.05, help="jitter after the change")
    parser.add_argument("--snr", type=float, help="SNR from all-zero predictors, the mode's use-case-1 SNR by default")
    parser.add_argument("--track-snr", type=float, help="SNR after the change, unchanged if not given")
    parser.add_argument("--sectors", type=int, default=40, help="sectors drawn before the change and after it")
    parser.add_argument("--fracs", default="4,5,6,7,8,9,10")
    parser.add_argument("--mus", default="0,1,2,3,4,5,6,7", help="MU of the sweep or of the adapted loads")
    parser.add_argument("--delays", default=f"0,{LINE_RATE_DELAY}")
    parser.add_argument("--load", type=int, default=0,
                        help="sectors a seed for the load with all-zero, adapted and fitted predictors instead")
    parser.add_argument("--frac", type=int, default=LMS_FRAC, help="F of the adapted load")
    parser.add_argument("--warmup", type=int, default=24, help="sectors adapted ahead of the load")
    parser.add_argument("--summary", help="file of an earlier load run, as JSON, whose table is printed again")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--out", help="file for every row, as JSON")
    args = parser.parse_args()
    if not 1 <= args.jobs <= 3:
        parser.error("one to three jobs")

    snr = SNR[args.mode] if args.snr is None else args.snr
    start = Noise(args.jitter, snr)
    seeds = parse_list(args.seeds)
    jobs = min(args.jobs, len(seeds))

    if args.load or args.summary:
        if args.summary:
            results = json.loads(Path(args.summary).read_text())
        else:
            count = len(seeds)
            with ProcessPoolExecutor(jobs) as pool:
                results = list(pool.map(load_figures, [args.mode] * count, seeds, [start] * count,
                                        [args.load] * count, [args.frac] * count, [parse_list(args.mus)] * count,
                                        [args.warmup] * count))
            if args.out:
                Path(args.out).write_text(json.dumps(results, indent=1))
            print(f"{args.mode}, jitter {start.jitter} at {snr} dB, F {args.frac}, {args.warmup} sectors adapted "
                  f"ahead, seeds {seeds}")
        print_load(results)
        return 0

    changed = Noise(args.track_jitter, snr if args.track_snr is None else args.track_snr)
    configs = [(f, m, d) for f in parse_list(args.fracs) for m in parse_list(args.mus) for d in parse_list(args.delays)]

    # one job a seed, so that every configuration of a seed shares its detections
    count = len(seeds)
    with ProcessPoolExecutor(jobs) as pool:
        results = list(pool.map(sweep, [args.mode] * count, seeds, [start] * count, [changed] * count,
                                [args.sectors] * count, [2 * args.sectors] * count, [configs] * count))

    rows = [row for result in results for row in result[0]]
    print(f"{args.mode}, jitter {start.jitter} at {start.snr_db} dB, then jitter {changed.jitter} at "
          f"{changed.snr_db} dB, {args.sectors} sectors each, seeds {seeds}")
    for seed, (_, references) in zip(seeds, results):
        print(f"seed {seed}: fit {references[0]}, after the change {references[1]}")
    print(" F  MU  delay  converge  track  swing  not_good  wrong_bits")
    for frac, mu, delay in configs:
        mine = [r for r in rows if (r["frac"], r["mu"], r["delay"]) == (frac, mu, delay)]
        converge = _worst([r["converge"] for r in mine])
        track = _worst([r["track"] for r in mine])
        swings = [s for r in mine for s in (r["converge_swing"], r["track_swing"]) if s is not None]
        print(f"{frac:2d}  {mu:2d}  {delay:5d}  {_text(converge):>8s}  {_text(track):>5s}  "
              f"{_text(max(swings) if swings else None):>5s}  {sum(r['not_good'] for r in mine):8d}  "
              f"{sum(r['wrong_bits'] for r in mine):10d}")
    if args.out:
        Path(args.out).write_text(json.dumps(rows, indent=1))
    return 0


if __name__ == "__main__":
    sys.exit(main())
