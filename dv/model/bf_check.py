#!/usr/bin/env python3
"""Compare a beamformer case's dumps, completions and timing with the model's expectations."""

import argparse
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import pst_bf_model as bf_model  # noqa: E402
from bf_gen import pattern_words  # noqa: E402

BLOCK_BYTES = 256
BEAT_BYTES = 16
FRAME_CYCLES_MAX = 821_000
UTILIZATION_CYCLES_MAX = 546_100
UTILIZATION_MIN = 0.90
TOKENS_PER_FRAME = 491_520
RMS_LIMIT = 0.01
AXIAL_LIMIT = 1.0
LATERAL_LIMIT = 1.0
SEARCH_LINES = 6
SEARCH_SAMPLES = 12


class CheckError(Exception):
    pass


def data_lines(path):
    try:
        text = Path(path).read_text()
    except OSError as error:
        raise CheckError(f"cannot read {path}: {error}") from error
    for number, line in enumerate(text.splitlines(), 1):
        line = line.strip()
        if line and not line.startswith("#"):
            yield number, line.split()


def read_dump(path, base, size):
    """Dumped bytes as 16-bit words from base, size bytes, every beat required."""
    words = np.zeros(size // 2, dtype=np.uint16)
    seen = np.zeros(size // BEAT_BYTES, dtype=bool)
    for number, fields in data_lines(path):
        try:
            address = int(fields[0], 16)
            value = bytes.fromhex(fields[1])
        except (ValueError, IndexError) as error:
            raise CheckError(f"{path}:{number}: {error}") from error
        if len(fields) != 2 or len(value) != 16:
            raise CheckError(f"{path}:{number}: not a dump line")
        offset = address - base
        if offset % BEAT_BYTES or not 0 <= offset < size:
            raise CheckError(f"{path}:{number}: address {address:x} outside the dump")
        beat = np.frombuffer(value[::-1], dtype="<u2")
        words[offset // 2:offset // 2 + 8] = beat
        seen[offset // BEAT_BYTES] = True
    if not seen.all():
        raise CheckError(f"{path}: {np.count_nonzero(~seen)} beats missing")
    return words


def output_words(frame):
    return frame.astype(np.int16).view(np.uint16)


def frame_words(directory, item):
    """The frame's samples, their fill before the job, and whether any word outside the samples
    (guards and line tails) was written."""
    pitch, lines, samples = item["out_pitch"], item["lines"], item["samples"]
    guard = item["guard"]
    after = item["guard_after"]
    if item.get("line_dumps"):
        data, untouched, outside = [], [], False
        for line, dump in enumerate(item["line_dumps"]):
            low = item["out_base"] + line * pitch - guard
            tail = after if line == lines - 1 else guard
            size = guard + -(-2 * samples // 16) * 16 + tail
            words = read_dump(directory / dump, low, size)
            fill = pattern_words(low, size // 2)
            inside = slice(guard // 2, guard // 2 + samples)
            data.append(words[inside])
            untouched.append(fill[inside])
            keep = np.ones(size // 2, dtype=bool)
            keep[inside] = False
            outside |= bool((words[keep] != fill[keep]).any())
        return np.array(data), np.array(untouched), outside
    low = item["out_base"] - guard
    size = lines * pitch + guard + after
    words = read_dump(directory / item["dump"], low, size)
    fill = pattern_words(low, size // 2)
    frame = words[guard // 2:guard // 2 + lines * pitch // 2].reshape(lines, pitch // 2)
    frame_fill = fill[guard // 2:guard // 2 + lines * pitch // 2].reshape(lines, pitch // 2)
    tail = guard // 2 + lines * pitch // 2
    outside = np.concatenate([words[:guard // 2] != fill[:guard // 2],
                              words[tail:] != fill[tail:],
                              (frame[:, samples:] != frame_fill[:, samples:]).ravel()]).any()
    return frame[:, :samples], frame_fill[:, :samples], bool(outside)


def check_region(directory, item, failures):
    """Every output word against the model, or the block rule for jobs cut short."""
    tag = item["tag"]
    lines, samples = item["lines"], item["samples"]
    expected = np.load(directory / f"expected_{tag}.npy")
    data, untouched, outside = frame_words(directory, item)
    model = output_words(expected)

    # Guards and line tails
    if outside:
        failures.append(f"tag {tag}: words written outside the frame's samples")

    status = item["status"]
    if status == "done":
        wrong = data != model
        if wrong.any():
            lines_hit, samples_hit = np.nonzero(wrong)
            l, k = int(lines_hit[0]), int(samples_hit[0])
            failures.append(
                f"tag {tag}: {np.count_nonzero(wrong)} of {wrong.size} output words differ, first "
                f"line {l} sample {k}: expected {int(expected[l, k])}, seen "
                f"{int(data[l, k].astype(np.int16))} (0x{int(data[l, k]):04x})")
        else:
            print(f"bf_check: tag {tag}: all {wrong.size} output words equal to the model")
        return int(np.count_nonzero(wrong)), 0

    # Jobs cut short: whole 256-byte blocks, or whole beats after a reset
    unit = (BEAT_BYTES if status == "reset" else BLOCK_BYTES) // 2
    mixed = 0
    written = 0
    for l in range(lines):
        for first in range(0, samples, unit):
            last = min(first + unit, samples)
            seen = data[l, first:last]
            if np.array_equal(seen, model[l, first:last]):
                written += 1
            elif not np.array_equal(seen, untouched[l, first:last]):
                mixed += 1
                if mixed <= 3:
                    failures.append(f"tag {tag}: line {l} samples {first} to {last - 1} are "
                                    "neither the model's output nor untouched")
    print(f"bf_check: tag {tag} ({status}): {written} blocks written, {mixed} bad")
    return mixed, written


def check_completions(directory, expected, failures):
    seen = [fields for _, fields in data_lines(directory / "completions.txt")]
    wanted = expected["completions"]
    pushes = {item["tag"]: item for item in expected["pushes"]}
    if len(seen) != len(wanted):
        failures.append(f"{len(seen)} completions popped, {len(wanted)} expected")
    for index, (want, got) in enumerate(zip(wanted, seen)):
        if want == "empty":
            if got != ["empty"]:
                failures.append(f"completion {index}: expected empty, seen {' '.join(got)}")
            continue
        if len(got) != 5:
            failures.append(f"completion {index}: cannot parse {' '.join(got)}")
            continue
        try:
            values = [int(v) for v in got]
        except ValueError:
            failures.append(f"completion {index}: cannot parse {' '.join(got)}")
            continue
        model = pushes[want["tag"]]["completion"]
        if want["status"] == 0:
            target = [want["tag"], 0] + model[2:]
            if values != target:
                failures.append(f"completion {index}: expected {target}, seen {values}")
        else:
            # A job cut short has counted part of its frame at most
            if values[:2] != [want["tag"], want["status"]]:
                failures.append(f"completion {index}: expected tag {want['tag']} status "
                                f"{want['status']}, seen {values}")
            elif values[3] > model[3] or values[4] > model[4] or values[2] > model[2]:
                failures.append(f"completion {index}: counts {values[2:]} exceed the whole "
                                f"job's {model[2:]}")


def check_accuracy(directory, item, failures):
    from scipy.signal import hilbert

    words = read_dump(directory / item["dump"], item["out_base"] - item["guard"],
                      item["lines"] * item["out_pitch"] + item["guard"] + item["guard_after"])
    guard = item["guard"] // 2
    frame = words[guard:guard + item["lines"] * item["out_pitch"] // 2]
    frame = frame.reshape(item["lines"], -1)[:, :item["samples"]].view(np.int16).astype(np.float64)
    reference = np.load(directory / item["reference"])
    peak = np.max(np.abs(reference))
    rms = float(np.sqrt(np.mean((frame - reference) ** 2)))
    print(f"bf_check: tag {item['tag']}: RMS difference {rms:.2f} = {100 * rms / peak:.3f} % of "
          f"peak {peak:.0f} (limit {100 * RMS_LIMIT:.1f} %)")
    if rms > RMS_LIMIT * peak:
        failures.append(f"tag {item['tag']}: RMS difference {100 * rms / peak:.3f} % of peak")

    envelope = np.abs(hilbert(frame, axis=1))
    worst_lateral = worst_axial = 0.0
    for x, z, _ in item["targets"]:
        line = (x * 64 - item["x0"]) / item["line_pitch"]
        sample = (z * 64 - item["z0"]) / 32
        found_line, found_sample = envelope_peak(envelope, line, sample)
        lateral = found_line - line
        axial = found_sample - sample
        worst_lateral = max(worst_lateral, abs(lateral))
        worst_axial = max(worst_axial, abs(axial))
        print(f"bf_check: tag {item['tag']}: target ({x}, {z}) at line {line:.2f} sample "
              f"{sample:.2f}, peak at line {found_line:.2f} sample {found_sample:.2f} "
              f"(lateral {lateral:+.2f}, axial {axial:+.2f})")
        if abs(lateral) > LATERAL_LIMIT or abs(axial) > AXIAL_LIMIT:
            failures.append(f"tag {item['tag']}: target ({x}, {z}) peak off by {lateral:+.2f} "
                            f"lines, {axial:+.2f} samples")
    return worst_lateral, worst_axial, len(item["targets"])


def parabolic(before, at, after):
    """Offset of a parabola's vertex through three equally spaced values, from the middle one.
    The middle value must be the largest, so the offset lies within half a step."""
    if before > at or after > at or before == at == after:
        return 0.0
    return 0.5 * (before - after) / (before - 2 * at + after)


def envelope_peak(envelope, line, sample):
    """Largest envelope value near the target, refined by a parabola on each axis. A maximum on the
    frame's edge, or on the search region's edge with a larger value outside it, keeps the whole
    line or sample on that axis."""
    lines, samples = envelope.shape
    l0 = max(0, int(round(line)) - SEARCH_LINES)
    l1 = min(lines, int(round(line)) + SEARCH_LINES + 1)
    k0 = max(0, int(round(sample)) - SEARCH_SAMPLES)
    k1 = min(samples, int(round(sample)) + SEARCH_SAMPLES + 1)
    part = envelope[l0:l1, k0:k1]
    pl, pk = np.unravel_index(np.argmax(part), part.shape)
    l, k = l0 + int(pl), k0 + int(pk)
    found_line, found_sample = float(l), float(k)
    if 0 < l < lines - 1:
        found_line += parabolic(envelope[l - 1, k], envelope[l, k], envelope[l + 1, k])
    if 0 < k < samples - 1:
        found_sample += parabolic(envelope[l, k - 1], envelope[l, k], envelope[l, k + 1])
    return found_line, found_sample


def traffic_segments(directory):
    """Read words and write bursts between posted completions, as [(reads, writes), ...]. Each
    segment ends at a completion, and the last one holds what came after the last completion."""
    segments = [([], [])]
    for number, fields in data_lines(directory / "traffic.txt"):
        kind = fields[0]
        if kind == "done" and len(fields) == 2:
            segments.append(([], []))
        elif kind == "reset" and len(fields) == 2:
            if segments[-1] != ([], []):
                raise CheckError(f"traffic.txt:{number}: a reset cut a job, which the traffic "
                                 "check does not follow")
        elif kind in ("ar", "aw") and len(fields) == 4:
            try:
                address, length = int(fields[1], 16), int(fields[2])
            except ValueError as error:
                raise CheckError(f"traffic.txt:{number}: {error}") from error
            if kind == "ar":
                segments[-1][0].extend((address >> 5) + i for i in range((length + 1) // 2))
            else:
                segments[-1][1].append((address, length))
        else:
            raise CheckError(f"traffic.txt:{number}: not a traffic line")
    return segments


def first_difference(seen, wanted):
    for index, (got, want) in enumerate(zip(seen, wanted)):
        if got != want:
            return index
    return min(len(seen), len(wanted))


def check_traffic(directory, expected, failures):
    """Each job's reads and writes against the traffic rules. A job cut short by an error or an
    abort has issued a prefix of them."""
    segments = traffic_segments(directory)
    pushes = expected["pushes"]
    if len(segments) != len(pushes) + 1:
        failures.append(f"traffic: {len(segments) - 1} completions posted, {len(pushes)} jobs pushed")
    for item, (reads, writes) in zip(pushes, segments):
        tag = item["tag"]
        wanted_writes = [tuple(burst) for burst in item["writes"]]
        for name, seen, wanted, unit in (("read", reads, item["reads"], 32),
                                         ("write", writes, wanted_writes, 1)):
            whole = item["status"] == "done"
            index = first_difference(seen, wanted)
            if index < len(seen) or (whole and len(seen) != len(wanted)):
                if index < len(seen) and index < len(wanted):
                    got, want = seen[index], wanted[index]
                    detail = (f"{name} {index} at {got * unit:x}, expected {want * unit:x}"
                              if name == "read" else
                              f"write burst {index} at {got[0]:x} with {got[1] + 1} beats, "
                              f"expected {want[0]:x} with {want[1] + 1}")
                elif index < len(seen):
                    detail = f"{len(seen) - len(wanted)} {name}s past the {len(wanted)} expected"
                else:
                    detail = f"{len(seen)} {name}s of {len(wanted)} expected"
                failures.append(f"tag {tag}: traffic: {detail}")
        print(f"bf_check: tag {tag} ({item['status']}): {len(reads)} of {len(item['reads'])} "
              f"read words, {len(writes)} of {len(wanted_writes)} write bursts")
    if len(segments) == len(pushes) + 1 and segments[-1] != ([], []):
        failures.append(f"traffic: {len(segments[-1][0])} read words and {len(segments[-1][1])} "
                        "write bursts after the last completion")


def check_throughput(directory, settings, failures):
    marks = {}
    for number, fields in data_lines(directory / "timing.txt"):
        if len(fields) != 2:
            raise CheckError(f"timing.txt:{number}: not a mark line")
        marks[fields[0]] = int(fields[1])
    try:
        start, end = marks[settings["start"]], marks[settings["end"]]
    except KeyError as error:
        raise CheckError(f"timing.txt: mark {error} missing") from error
    frames = settings["frames"]
    per_frame = (end - start) / frames
    lines = list(data_lines(directory / "utilization.txt"))
    if len(lines) != 1 or len(lines[0][1]) != 2:
        raise CheckError("utilization.txt: expected one line of two counts")
    try:
        tokens, total = (int(v) for v in lines[0][1])
    except ValueError as error:
        raise CheckError(f"utilization.txt: {error}") from error
    busy = tokens / (end - start)
    print(f"bf_check: {per_frame:.0f} cycles per frame over {frames} frames "
          f"(limit {FRAME_CYCLES_MAX}, {UTILIZATION_CYCLES_MAX} for {UTILIZATION_MIN:.0%} "
          f"utilization), {575e6 / per_frame:.0f} frames per second at 575 MHz")
    print(f"bf_check: token cycles {tokens} of {total} simulated ({tokens / total:.1%}), "
          f"{busy:.1%} of the frames' time, {tokens / frames:.0f} per frame "
          f"(ideal {TOKENS_PER_FRAME})")
    if per_frame > FRAME_CYCLES_MAX:
        failures.append(f"{per_frame:.0f} cycles per frame, limit {FRAME_CYCLES_MAX}")
    if per_frame > UTILIZATION_CYCLES_MAX:
        failures.append(f"{per_frame:.0f} cycles per frame, utilization limit "
                        f"{UTILIZATION_CYCLES_MAX}")
    if busy < UTILIZATION_MIN:
        failures.append(f"lane utilization {busy:.1%} of the frames' time")


def check(case_path, directory, sizes):
    json.loads(Path(case_path).read_text())
    try:
        expected = json.loads((directory / "expected.json").read_text())
    except (OSError, ValueError) as error:
        raise CheckError(f"cannot read expected.json: {error}") from error
    if expected.get("sizes") != sizes:
        raise CheckError(f"expected.json was generated for {expected.get('sizes')}, the check "
                         f"runs for {sizes}")
    failures = []
    check_completions(directory, expected, failures)
    worst_lateral = worst_axial = 0.0
    targets = 0
    for item in expected["pushes"]:
        check_region(directory, item, failures)
        if "accuracy" in expected["checks"] and item.get("reference"):
            if item["status"] == "done":
                lateral, axial, count = check_accuracy(directory, item, failures)
                worst_lateral = max(worst_lateral, lateral)
                worst_axial = max(worst_axial, axial)
                targets += count
    if targets:
        print(f"bf_check: worst peak offset {worst_lateral:.2f} line and {worst_axial:.2f} sample "
              f"over {targets} targets (limit {LATERAL_LIMIT:g} line and {AXIAL_LIMIT:g} sample)")
    if "throughput" in expected["checks"]:
        check_throughput(directory, expected["throughput"], failures)
    if "traffic" in expected["checks"]:
        check_traffic(directory, expected, failures)
    return failures


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("case")
    parser.add_argument("--out", required=True)
    parser.add_argument("--sizes", default="",
                        help='parameters of the build, "NAME=VALUE ..."; empty for the full build')
    args = parser.parse_args()
    try:
        sizes = bf_model.parse_sizes(args.sizes)
        bf_model.configure(sizes)
        failures = check(args.case, Path(args.out), sizes)
    except (CheckError, OSError, ValueError, KeyError, ImportError) as error:
        print(f"bf_check: FAIL: {error}")
        return 1
    for failure in failures:
        print(f"bf_check: {failure}")
    if failures:
        print(f"bf_check: FAIL: {failures[0]}")
        return 1
    print("bf_check: pass")
    return 0


if __name__ == "__main__":
    sys.exit(main())
