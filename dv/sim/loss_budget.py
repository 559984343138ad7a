#!/usr/bin/env python3
"""Loss budget of the receive chain model: FER with one element at a time replaced by its ideal."""

import argparse
import concurrent.futures
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "model"))

import cvt_chain  # noqa: E402
import cvt_fer  # noqa: E402
import cvt_model  # noqa: E402

MODES = {"BPSK": 0, "QPSK": 1, "OQPSK": 2}

# Chain cases: keyword arguments of cvt_chain.link
CASES = {
    "documented": {},
    "agc": {"ideal": ("agc",)},
    "coarse": {"ideal": ("coarse",)},
    "phase": {"ideal": ("phase",)},
    "timing": {"ideal": ("timing",)},
    "headers": {"ideal": ("headers",)},
    "scale": {"ideal": ("scale",)},
    "presence": {"ideal": ("presence",)},
    "all": {"ideal": tuple(e for e in cvt_chain.IDEAL_ELEMENTS if e != "presence")},
    "transfer": {"carrier": "transfer"},
    "ffc-half": {"gains": {"ffc_kp": cvt_chain.DEFAULT_GAINS["ffc_kp"] / 2,
                           "ffc_ki": cvt_chain.DEFAULT_GAINS["ffc_ki"] / 4}},
    "ffc-double": {"gains": {"ffc_kp": cvt_chain.DEFAULT_GAINS["ffc_kp"] * 2,
                             "ffc_ki": cvt_chain.DEFAULT_GAINS["ffc_ki"] * 4}},
    "agc-slow": {"gains": {"agc": cvt_chain.DEFAULT_GAINS["agc"] / 4}},
    "transfer-half": {"carrier": "transfer", "gains": {"ffc_kp": cvt_chain.DEFAULT_GAINS["ffc_kp"] / 2,
                                                       "ffc_ki": cvt_chain.DEFAULT_GAINS["ffc_ki"] / 4}},
}

# Variants of the earlier loops, which the held loops do not take
TRACKING_ONLY = ("transfer", "ffc-half", "ffc-double", "transfer-half")

# Decoder cases with ideal synchronization: (LLR source, decoder) of cvt_fer.fer_point
DECODER_CASES = {
    "float-minsum": ("exact", "minsum"),
    "quantized-fixed": ("exact", "fixed"),
    "demapper-fixed": ("demap", "fixed"),
}


def one_link(job):
    """Counted frames of one link from its first good frame on, by fate."""
    case, ebn0, frames, mod, k, loops, seed = job
    rng = np.random.default_rng(seed)
    result = cvt_chain.link(frames, MODES[mod], ebn0, rng, delay=rng.uniform(1148, 1328), decode_k=k, sync="search",
                            loops=loops, **CASES[case])
    first = cvt_chain.first_good_delivered(result)
    outcome = result["outcome"][first - 1:] if first > 0 else result["outcome"]
    counts = {fate: int((outcome == fate).sum()) for fate in ("good", "failed", "discarded", "missed")}
    counts.update(losses=result["losses"], unconfirmed=result["unconfirmed"],
                  scale=float(np.median(result["scale_ratios"])) if len(result["scale_ratios"]) else np.nan)

    # Carrier phase error on the counted symbols, modulo the lock spacing (90 degrees, 180 for BPSK), and
    # changes of its lock position from slot to slot
    times = np.array([s[2] for s in result["symbols"]])
    counted = times >= result["truth"][max(first, 1) - 1]
    residual = result["carrier_residual"][counted]
    positions = 2 if mod == "BPSK" else 4
    slot_symbols = cvt_model.frame_length_symbols(MODES[mod])
    wrapped = (positions * residual + 0.5) % 1 - 0.5
    slot = len(residual) // slot_symbols * slot_symbols
    quadrants = np.round(positions * residual[:slot].reshape(-1, slot_symbols).mean(axis=1))
    counts.update(phase_square=float(np.sum((360 / positions * wrapped) ** 2)), phase_symbols=len(wrapped),
                  slips=int(np.count_nonzero(np.diff(quadrants))))

    # presence read absent on the counted symbols that the transmitter sent, and unsettled fixed points
    if "present" in result:
        sent = counted & result["true_present"]
        counts.update(sent_symbols=int(sent.sum()), absent_symbols=int((sent & ~result["present"]).sum()))
    else:
        counts.update(sent_symbols=0, absent_symbols=0)
    # First held word and, for the held loops, the carrier frequency of both loops at the end, in percent of
    # the symbol rate. The earlier loops report the phase loop's frequency alone.
    rate = 100 * cvt_chain.SAMPLES_PER_SYMBOL
    words = result["cfc_words"]
    counts.update(held_word=float(words[cvt_chain.ACQUISITION_BLOCKS - 1] * rate)
                  if len(words) >= cvt_chain.ACQUISITION_BLOCKS else np.nan,
                  final_frequency=float(result["ffc_frequency"][-1] * rate))
    counts.update(unconverged=int(not result["converged"]),
                  requests=len(result["restart_requests"]) if "restart_requests" in result else 0)
    return counts


def decoder_point(job):
    case, ebn0, frames, mod, k, seed = job
    source, decoder = DECODER_CASES[case]
    result = cvt_fer.fer_point(ebn0, frames, 16, k, np.random.default_rng(seed), decoders=(decoder,), source=source,
                               mod=MODES[mod])
    return result[decoder]["errors"], frames


def side_checks():
    """AGC gain ripple on a steady OQPSK signal at 4 dB, and the range of the bit-exact demapper's codes."""
    rng = np.random.default_rng(3)
    samples, _ = cvt_chain.transmit_stream(rng.integers(0, 2, (20, cvt_model.INFO_BITS), dtype=np.uint8),
                                           cvt_model.OQPSK)
    converter = cvt_chain.add_awgn(samples, 4.0, 0, rng) * 0.25 / np.sqrt(cvt_chain.rail_energy(0) / 4)
    for gain in (cvt_chain.DEFAULT_GAINS["agc"], cvt_chain.DEFAULT_GAINS["agc"] / 4):
        trace = []
        cvt_chain.agc(converter, mu=gain, gains=trace)
        levels = 20 * np.log10(np.array(trace[2000:-2000]))
        print(f"AGC loop gain {gain:.3f}: gain ripple {levels.std():.2f} dB RMS, {np.ptp(levels):.1f} dB peak to peak")

    rng = np.random.default_rng(2)
    for ebn0 in (3.75, 4.0, 4.25):
        payloads = rng.integers(0, 2, (300, cvt_model.INFO_BITS), dtype=np.uint8)
        codes, _ = cvt_fer.demapped_llr(payloads, ebn0, rng)
        magnitude = np.abs(codes)
        print(f"demapper at {ebn0} dB, 300 frames: mean |code| {magnitude.mean():.1f}, "
              f"at 63 {np.mean(magnitude >= 63):.2e}, zero {np.mean(magnitude == 0):.3f}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cases", default=",".join(CASES), help=f"comma-separated, from {', '.join(CASES)} "
                        f"and {', '.join(DECODER_CASES)}")
    parser.add_argument("--ebn0", default="4.0,3.75,4.25")
    parser.add_argument("--links", type=int, default=21)
    parser.add_argument("--frames", type=int, default=100, help="frames per link")
    parser.add_argument("--decoder-frames", type=int, default=4000)
    parser.add_argument("--mod", default="OQPSK")
    parser.add_argument("--k", type=int, default=2)
    parser.add_argument("--loops", choices=("held", "tracking"), default="held",
                        help="loops as specified, or the earlier revision whose coarse word went on tracking")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--side", action="store_true", help="AGC ripple and demapper code range only")
    parser.add_argument("--per-link", action="store_true", help="also print each link's counts")
    args = parser.parse_args()
    if args.side:
        side_checks()
        return

    points = cvt_fer.parse_range(args.ebn0)
    cases = args.cases.split(",")
    if args.loops == "held" and set(cases) & set(TRACKING_ONLY):
        parser.error(f"cases {', '.join(TRACKING_ONLY)} need --loops tracking")
    print(f"loss budget: {args.mod}, {args.loops} loops, {args.links} links of {args.frames} frames from reset per "
          f"point, signal 1148 to 1328 samples after reset, counted from each link's first good frame, K {args.k}, "
          f"seed {args.seed}")
    print(f"{'case':>16} {'Eb/N0':>6} {'frames':>6} {'errors':>6} {'FER':>8} {'95% interval':>19} "
          f"{'before':>6} {'discard':>7} {'decoder':>7} {'losses':>6} {'unconf':>6} {'scale':>6} {'phase':>5} "
          f"{'slips':>5} {'absent':>7} {'restarts':>8} {'unsettled':>9}", flush=True)
    with concurrent.futures.ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for ebn0 in points:
            for case in cases:
                i = int(round(ebn0 * 100))
                if case in DECODER_CASES:
                    # with ideal synchronization "before" the decoder loses nothing
                    chunks = [(case, ebn0, args.decoder_frames // 4, args.mod, args.k,
                               args.seed * 100000 + i * 10 + j) for j in range(4)]
                    results = list(pool.map(decoder_point, chunks))
                    errors, frames = (sum(r[c] for r in results) for c in range(2))
                    before = discarded = losses = unconfirmed = slips = requests = unconverged = 0
                    decoder, scale, phase, absent = errors, np.nan, np.nan, np.nan
                else:
                    jobs = [(case, ebn0, args.frames, args.mod, args.k, args.loops, args.seed * 1000 + i * 100 + j)
                            for j in range(args.links)]
                    links = list(pool.map(one_link, jobs))
                    if args.per_link:
                        for j, r in enumerate(links):
                            print(f"{case:>16} {ebn0:6.2f} link {j:2d}: good {r['good']}, failed {r['failed']}, "
                                  f"discarded {r['discarded']}, missed {r['missed']}, losses {r['losses']}, "
                                  f"slips {r['slips']}, phase {np.sqrt(r['phase_square'] / r['phase_symbols']):.1f}, "
                                  f"held word {r['held_word']:+.3f} %, final frequency {r['final_frequency']:+.3f} %")
                    keys = [key for key in links[0] if key not in ("scale", "held_word", "final_frequency")]
                    total = {key: sum(r[key] for r in links) for key in keys}
                    phase = np.sqrt(total["phase_square"] / total["phase_symbols"])
                    slips = total["slips"]
                    frames = total["good"] + total["failed"] + total["discarded"] + total["missed"]
                    errors = frames - total["good"]
                    before = total["discarded"] + total["missed"]
                    discarded, decoder = total["discarded"], total["failed"]
                    losses, unconfirmed = total["losses"], total["unconfirmed"]
                    scale = float(np.nanmedian([r["scale"] for r in links]))
                    absent = total["absent_symbols"] / total["sent_symbols"] if total["sent_symbols"] else np.nan
                    requests, unconverged = total["requests"], total["unconverged"]
                low, high = cvt_fer.fer_bound(errors, frames)
                print(f"{case:>16} {ebn0:6.2f} {frames:6d} {errors:6d} {errors / frames:8.4f} [{low:8.2e},{high:8.2e}] "
                      f"{before:6d} {discarded:7d} {decoder:7d} {losses:6d} {unconfirmed:6d} {scale:6.3f} {phase:5.1f} "
                      f"{slips:5d} {absent:7.4f} {requests:8d} {unconverged:9d}", flush=True)


if __name__ == "__main__":
    main()
