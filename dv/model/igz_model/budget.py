import time
from concurrent.futures import ProcessPoolExecutor

import numpy as np

from .targets import BOXCARS, SNR_TARGET, print_budget

STAGES = ("box", "delay", "fnorm", "fquant", "requant", "truedev", "estimate", "hits", "model")
LEGEND = (
    "box: best of the five boxcars on the unquantized data, injected delays, true noise",
    "delay: the same at the delays of the plan",
    "fnorm: running mean and variance of the model kept in floating point",
    "fquant: fnorm rounded to 4 bits and clipped in floating point",
    "requant: the model's 4-bit samples",
    "truedev: the S/N stage's reference over the true deviation of the 4-bit samples",
    "estimate: the S/N stage's reference and deviation, hits: highest hit near the pulse",
    "model: highest S/N among the records of the pulse, storm records aside",
)


def stream_jobs(seed, count=200, streams=8, build="full", ndm=1024, spacing=384, snr_range=(15.0, 25.0)):
    per_stream = [count // streams + (1 if k < count % streams else 0) for k in range(streams)]
    firsts = np.cumsum([0] + per_stream[:-1])
    return [(n, seed * 100 + k, build, ndm, spacing, snr_range, int(firsts[k])) for k, n in enumerate(per_stream) if n]


def snr_budget(seeds, beams=1, workers=3):
    """Loss budget of the S/N target, stage by stage, over the pulses of every seed."""
    began = time.time()
    if beams == 4:
        from .targets4 import _snr_chunk

        jobs = [job for seed in seeds for job in stream_jobs(seed, build="full4", ndm=256)]
    else:
        from .targets import _snr_chunk

        jobs = [job for seed in seeds for job in stream_jobs(seed)]
    with ProcessPoolExecutor(max_workers=workers) as pool:
        chunks = list(pool.map(_snr_chunk, jobs))
    rows = []
    for job, chunk in zip(jobs, chunks):
        for row in chunk:
            beam, row = (row[0], row[1:]) if beams == 4 else (0, row)
            rows.append((job[1] // 100, beam) + tuple(row))

    print(f"S/N loss budget: pulse seeds {', '.join(map(str, seeds))}, {beams} beam(s), {len(rows)} pulses")
    print("mean and lowest S/N over the matched filter after each stage:")
    for line in LEGEND:
        print(f"  {line}")
    ratio = lambda row, stage: row[8][stage] / row[6]  # noqa: E731
    print_budget([(row[5], row) for row in rows], STAGES, ratio)

    print("deviation in force over the true deviation of the 4-bit samples, mean over pulses:")
    deviation = np.array([row[8]["deviation"] for row in rows])
    print("  " + "  ".join(f"width {width} {value:.3f}" for width, value in zip(BOXCARS, deviation.mean(axis=0))))

    misses = [row for row in rows if row[7] / row[6] < SNR_TARGET]
    print(f"pulses under {SNR_TARGET:.2f}: {len(misses)}")
    if misses:
        print("  seed beam spectrum trial width  " + "  ".join(f"{stage:>8s}" for stage in STAGES))
    for seed, beam, _, at, trial, width, ideal, peak, stages in misses:
        cells = "  ".join(f"{stages[stage] / ideal:8.3f}" for stage in STAGES)
        print(f"  {seed:4d} {beam:4d} {at:8d} {trial:5d} {width:5d}  {cells}")
    print(f"({time.time() - began:.0f} s)")
    return 0
