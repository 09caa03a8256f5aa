#!/usr/bin/env python3
"""Build the memory image, job list, expected records and testbench settings of a test case."""

import argparse
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import pst_model as model  # noqa: E402

SAMPLE_MIN = -2048
SAMPLE_MAX = 2047
FRAME_ALIGN = 4096
# Guard lines and line tails get at most this many junk words, so that huge pitches stay sparse
JUNK_WORDS_MAX = 2048
OUT_ALIGN = 256
ADDRESS_LIMIT = 1 << 40
DEFAULT_MEMORY_BASE = 0x10_0000
STATUS_TOKENS = {0: "0", 1: "1", 2: "2", "refused": "refused", "reset": "reset"}

PAIR_KEYS = {"lines", "samples", "kind", "field", "axial", "lateral", "noise", "scale", "range",
             "sigma", "shift", "ref", "search", "plants", "patches", "upper_bits", "pitch",
             "rms", "levels", "at"}
JOB_KEYS = {"pair", "threshold", "tag", "status", "queue_full", "after_reset", "lines",
            "samples", "pitch", "ref_base", "search_base", "out_base", "misalign"}
CASE_KEYS = {"seed", "memory_base", "pairs", "jobs", "read_error", "write_error", "tb", "checks",
             "expect", "testbench"}
CHECKS = {"records", "accuracy", "speckle", "throughput"}


class CaseError(Exception):
    pass


def load_case(path):
    try:
        case = json.loads(Path(path).read_text())
    except (OSError, ValueError) as error:
        raise CaseError(f"cannot read {path}: {error}") from error
    unknown = set(case) - CASE_KEYS
    if unknown:
        raise CaseError(f"unknown case keys {sorted(unknown)}")
    for name, pair in case.get("pairs", {}).items():
        if set(pair) - PAIR_KEYS:
            raise CaseError(f"pair {name}: unknown keys {sorted(set(pair) - PAIR_KEYS)}")
    for index, job in enumerate(case.get("jobs", [])):
        if set(job) - JOB_KEYS:
            raise CaseError(f"job {index}: unknown keys {sorted(set(job) - JOB_KEYS)}")
    if set(case.get("checks", [])) - CHECKS:
        raise CaseError(f"unknown checks {sorted(set(case['checks']) - CHECKS)}")
    return case


def parse_int(value):
    return int(value, 0) if isinstance(value, str) else int(value)


# Frames
def clip(frame):
    return np.clip(np.rint(frame), SAMPLE_MIN, SAMPLE_MAX).astype(np.int64)


def uniform(rng, spec, shape):
    low, high = spec.get("range", [SAMPLE_MIN, SAMPLE_MAX])
    return rng.integers(low, high + 1, shape, dtype=np.int64)


def synthetic():
    # SciPy takes over a second to import, so only cases with synthetic fields load it
    import speckle
    return speckle


def field(rng, spec, lines, samples):
    kind = spec.get("field", "random")
    if kind == "random":
        return uniform(rng, spec, (lines, samples))
    if kind == "binary":
        levels = spec.get("levels", [SAMPLE_MAX, SAMPLE_MIN])
        return rng.choice(np.array(levels, np.int64), (lines, samples))
    if kind == "smooth":
        sigma_lines, sigma_samples = spec.get("sigma", [1.0, 4.0])
        return synthetic().smooth_field(rng, lines, samples, sigma_lines, sigma_samples,
                                        spec.get("rms", 400))
    raise CaseError(f"unknown field {kind}")


def shifted_pair(rng, spec, lines, samples):
    axial = int(spec.get("axial", 0))
    lateral = int(spec.get("lateral", 0))
    margin_lines, margin_samples = abs(lateral), abs(axial)
    base = field(rng, spec, lines + 2 * margin_lines, samples + 2 * margin_samples)
    ref = base[margin_lines:margin_lines + lines, margin_samples:margin_samples + samples]
    search = base[margin_lines - lateral:margin_lines - lateral + lines,
                  margin_samples - axial:margin_samples - axial + samples]
    search = search * int(spec.get("scale", 1))
    if spec.get("noise"):
        search = search + rng.normal(0.0, float(spec["noise"]), search.shape)
    return ref.copy(), clip(search)


def line_pair(rng, spec, lines, samples):
    axial = int(spec.get("axial", 0))
    margin = abs(axial)
    line = uniform(rng, spec, (1, samples + 2 * margin))
    ref = np.repeat(line[:, margin:margin + samples], lines, axis=0)
    search = np.repeat(line[:, margin - axial:margin - axial + samples], lines, axis=0)
    return ref, search


def kernel_for_scales(rng, scales, prefer, amplitude):
    """Draw a kernel whose copy at scale `prefer` has a strictly larger lane value than the
    copies at the other scales."""
    for _ in range(200):
        kernels = rng.integers(-amplitude, amplitude + 1, (100000, model.N), dtype=np.int64)
        sk = kernels.sum(axis=1)
        ek = model.N * (kernels * kernels).sum(axis=1) - sk * sk
        lanes = {scale: model.lane_values(scale * ek, ek, scale * scale * ek)
                 for scale in set(scales)}
        others = [lanes[scale] for scale in set(scales) if scale != prefer]
        good = (ek > 0) & np.all([lanes[prefer] > other for other in others], axis=0)
        if np.any(good):
            chosen = kernels[np.argmax(good)]
            return chosen.reshape(model.KERNEL_LINES, model.KERNEL_SAMPLES)
    raise CaseError(f"no kernel found with scale {prefer} ahead of {scales}")


def plant_pair(rng, spec, lines, samples):
    ref = uniform(rng, spec, (lines, samples))
    search = uniform(rng, spec, (lines, samples))
    written = np.zeros((lines, samples), bool)
    kernels_written = np.zeros((lines, samples), bool)
    for plant in spec["plants"]:
        i, j = plant["point"]
        x, y = model.point_position(i, j)
        copies = plant["copies"]
        scales = [copy[2] for copy in copies]
        if "prefer" in plant:
            kernel = kernel_for_scales(rng, scales, plant["prefer"], plant.get("amplitude", 600))
        else:
            limit = SAMPLE_MAX // max(abs(scale) for scale in scales)
            kernel = rng.integers(-limit, limit + 1, (model.KERNEL_LINES, model.KERNEL_SAMPLES))
        if y - 2 < 0 or y + 3 > lines or x - 12 < 0 or x + 12 > samples:
            raise CaseError(f"plant at point {i},{j} has its kernel outside the frame")
        if kernels_written[y - 2:y + 3, x - 12:x + 12].any():
            raise CaseError(f"plant kernel of point {i},{j} overlaps another kernel")
        kernels_written[y - 2:y + 3, x - 12:x + 12] = True
        ref[y - 2:y + 3, x - 12:x + 12] = kernel
        for a, b, scale in copies:
            top, left = y + b - 2, x + a - 12
            if top < 0 or top + 5 > lines or left < 0 or left + 24 > samples:
                raise CaseError(f"plant copy {a},{b} of point {i},{j} leaves the frame")
            if written[top:top + 5, left:left + 24].any():
                raise CaseError(f"plant copy {a},{b} of point {i},{j} overlaps another copy")
            written[top:top + 5, left:left + 24] = True
            search[top:top + 5, left:left + 24] = kernel * scale
    return ref, search


def constant_frame(rng, spec, key, lines, samples):
    value = spec.get(key, 0)
    if value == "random":
        return uniform(rng, spec, (lines, samples))
    return np.full((lines, samples), int(value), np.int64)


def build_pair(rng, spec):
    lines, samples = int(spec["lines"]), int(spec["samples"])
    kind = spec.get("kind", "random")
    if kind == "random":
        ref, search = uniform(rng, spec, (lines, samples)), uniform(rng, spec, (lines, samples))
    elif kind == "shift":
        ref, search = shifted_pair(rng, spec, lines, samples)
    elif kind == "speckle":
        ref, search = synthetic().speckle_pair(rng, lines, samples, float(spec["shift"]))
    elif kind == "constant":
        ref = constant_frame(rng, spec, "ref", lines, samples)
        search = constant_frame(rng, spec, "search", lines, samples)
    elif kind == "ramp":
        samples_index = np.arange(samples)[None, :]
        ref = np.repeat(spec["ref"][0] + spec["ref"][1] * samples_index, lines, axis=0)
        search = np.repeat(spec["search"][0] + spec["search"][1] * samples_index, lines, axis=0)
    elif kind == "lines":
        ref, search = line_pair(rng, spec, lines, samples)
    elif kind == "plant":
        ref, search = plant_pair(rng, spec, lines, samples)
    else:
        raise CaseError(f"unknown pair kind {kind}")

    for patch in spec.get("patches", []):
        line0, line1 = patch["lines"]
        sample0, sample1 = patch["samples"]
        targets = {"ref": [ref], "search": [search], "both": [ref, search]}[patch["frame"]]
        for frame in targets:
            frame[line0:line1, sample0:sample1] = int(patch["value"])

    for frame in (ref, search):
        if frame.min() < SAMPLE_MIN or frame.max() > SAMPLE_MAX:
            raise CaseError("a sample is outside 12 bits")
    return ref, search


# Memory image
class Memory:

    def __init__(self, rng, cursor):
        self.rng = rng
        self.cursor = cursor
        self.words = {}

    def allocate(self, size, align):
        base = -(-self.cursor // align) * align
        self.cursor = base + size
        return base

    def put_line(self, address, words16):
        """Store 16-bit words from a 16-byte aligned address. Guard words past the top of the
        40-bit space are left out, because no address reaches them."""
        words16 = np.asarray(words16, np.uint16)
        beats = words16.reshape(-1, 8)[:, ::-1].astype(">u2").tobytes().hex()
        for beat in range(len(words16) // 8):
            if address + 16 * beat < ADDRESS_LIMIT:
                self.words[address + 16 * beat] = beats[32 * beat:32 * beat + 32]

    def junk(self, address, count):
        self.put_line(address, self.rng.integers(0, 1 << 16, count))

    def place_frame(self, frame, pitch, upper_bits):
        lines, samples = frame.shape
        base = self.allocate(lines * pitch + 2 * pitch, FRAME_ALIGN) + pitch
        words = frame & 0xFFF
        if upper_bits == "sign":
            words = frame & 0xFFFF
        elif upper_bits == "random":
            words = words | (self.rng.integers(0, 16, frame.shape) << 12)
        elif upper_bits != "zero":
            raise CaseError(f"unknown upper_bits {upper_bits}")

        # Guard lines and line tails hold junk that must never reach a record
        self.junk(base - pitch, min(pitch // 2, JUNK_WORDS_MAX))
        self.junk(base + lines * pitch, min(pitch // 2, JUNK_WORDS_MAX))
        if base + (lines - 1) * pitch + 2 * samples > ADDRESS_LIMIT:
            raise CaseError(f"frame at {base:#x} runs past the 40-bit address space")
        for line in range(lines):
            self.put_line(base + line * pitch, words[line])
            if pitch > 2 * samples:
                self.junk(base + line * pitch + 2 * samples,
                          min((pitch - 2 * samples) // 2, JUNK_WORDS_MAX))
        self.cursor += FRAME_ALIGN
        return base

    def write(self, path):
        with open(path, "w") as handle:
            for address in sorted(self.words):
                handle.write(f"{address:010x} {self.words[address]}\n")


# Jobs
def parameter_refusal(job):
    """Reason the specification refuses these parameters, or None."""
    for name in ("ref_base", "search_base", "out_base"):
        if job[name] & 0xFF:
            return f"{name} not 256-byte aligned"
    if job["pitch"] & 0xFF:
        return "pitch not a multiple of 256"
    if job["pitch"] < 2 * job["samples"]:
        return "pitch below 2S"
    if not 1 <= job["lines"] <= 192:
        return "L outside 1 to 192"
    if not 16 <= job["samples"] <= 2048 or job["samples"] % 16:
        return "S outside 16 to 2048 or not a multiple of 16"
    return None


def threshold_q15(value, tracking):
    if value is None:
        return 0
    if isinstance(value, dict):
        if "q15" in value:
            return int(value["q15"])
        i, j = value["point"]
        return int(tracking.ncc[j * tracking.columns + i]) + int(value.get("offset", 0))
    return max(-32768, min(32767, int(round(float(value) * 32768))))


def estimate_cycles(job, tb):
    lines, samples = job["lines"], job["samples"]
    columns, rows = model.grid_size(lines, samples)
    stall = 1.0 + 2.0 * tb.get("stall_percent", 0) / 100.0
    beats = 2 * lines * samples / 8
    latency = tb.get("read_latency", 20) + tb.get("write_latency", 10)
    return int(2 * (columns * rows * 60 * stall + beats * stall + 40 * latency + 8000))


def build(case, out):
    seed = int(case.get("seed", 1))
    rng = np.random.default_rng(seed)
    memory = Memory(rng, parse_int(case.get("memory_base", DEFAULT_MEMORY_BASE)))
    tb = {key: int(value) for key, value in case.get("tb", {}).items()}

    # Frame pairs
    pairs = {}
    for name, spec in case.get("pairs", {}).items():
        ref, search = build_pair(rng, spec)
        samples = ref.shape[1]
        pitch = parse_int(spec.get("pitch", -(-2 * samples // 256) * 256))
        if "at" in spec:
            memory.cursor = parse_int(spec["at"])
        upper = spec.get("upper_bits", "sign")
        pairs[name] = {
            "ref": ref, "search": search, "pitch": pitch,
            "ref_base": memory.place_frame(ref, pitch, upper),
            "search_base": memory.place_frame(search, pitch, upper),
            "tracking": model.Tracking(ref, search),
        }

    # Jobs and their output ranges
    jobs = []
    reset_seen = False
    for index, spec in enumerate(case["jobs"]):
        pair = pairs[spec["pair"]]
        lines = int(spec.get("lines", pair["ref"].shape[0]))
        samples = int(spec.get("samples", pair["ref"].shape[1]))
        columns, rows = model.grid_size(lines, samples)
        points = columns * rows
        out_base = memory.allocate(max(8 * points, OUT_ALIGN), FRAME_ALIGN)
        memory.cursor += FRAME_ALIGN
        job = {
            "index": index, "pair": spec["pair"], "lines": lines, "samples": samples,
            "pitch": parse_int(spec.get("pitch", pair["pitch"])),
            "ref_base": parse_int(spec.get("ref_base", pair["ref_base"])),
            "search_base": parse_int(spec.get("search_base", pair["search_base"])),
            "out_base": parse_int(spec.get("out_base", out_base)),
            "tag": int(spec.get("tag", index)) & 0xFF,
            "status": spec.get("status", 0),
            "after_reset": bool(spec.get("after_reset", False)),
            "points": points,
        }
        for name, offset in spec.get("misalign", {}).items():
            job[name] += int(offset)
        job["threshold"] = threshold_q15(spec.get("threshold"), pair["tracking"])
        if job["status"] not in STATUS_TOKENS:
            raise CaseError(f"job {index}: unknown status {job['status']}")

        refusal = parameter_refusal(job)
        if refusal and job["status"] != "refused":
            raise CaseError(f"job {index}: {refusal}, so its status must be refused")
        if not refusal and job["status"] == "refused" and not spec.get("queue_full"):
            raise CaseError(f"job {index}: valid parameters but refused without queue_full")
        if not refusal:
            if (lines, samples) != pair["ref"].shape:
                raise CaseError(f"job {index}: size differs from pair {spec['pair']}")
            job["records"] = pair["tracking"].records_for(job["threshold"])
        if job["after_reset"] and not reset_seen:
            reset_seen = True
            job["reset_before"] = True
        jobs.append(job)

    if reset_seen != ("reset_at_cycle" in tb):
        raise CaseError("after_reset jobs and tb reset_at_cycle go together")

    # Error addresses, each with its response code (2 SLVERR unless given). A read error with
    # rest set also answers every later beat of its burst with an error.
    errors = []
    read_errors = listed(case.get("read_error"))
    write_errors = listed(case.get("write_error"))
    read_error_jobs = {error["job"] for error in read_errors}
    for error in read_errors:
        job = jobs[error["job"]]
        base = job["ref_base"] if error["stream"] == "ref" else job["search_base"]
        if not 0 <= error["line"] < job["lines"] or 16 * error["beat"] >= 2 * job["samples"]:
            raise CaseError("read error outside the frame")
        address = base + error["line"] * job["pitch"] + 16 * error["beat"]
        if job["status"] not in (1, "reset"):
            raise CaseError("the job with the read error must expect status 1 or a reset")
        check_first_reader(jobs, error["job"], address)
        errors.append(("rerr_addr", address))
        errors.append(("rerr_resp", response_code(error)))
        if error.get("rest"):
            errors.append(("rerr_rest", 1))
    for error in write_errors:
        job = jobs[error["job"]]
        if 256 * error["burst"] >= 8 * job["points"]:
            raise CaseError("write error past the last record")
        errors.append(("werr_addr", job["out_base"] + 256 * error["burst"]))
        errors.append(("werr_resp", response_code(error)))
        expected = {1 if tb.get("rerr_werr_same_cycle") else 2, "reset"}
        if error["job"] in read_error_jobs:
            expected |= {1, 2}
        if job["status"] not in expected:
            allowed = ", ".join(sorted(map(str, expected)))
            raise CaseError(f"the job with the write error must expect status {allowed}")
    tb.setdefault("seed", seed)
    if "timeout_cycles" not in tb:
        accepted = [job for job in jobs if job["status"] != "refused"]
        total = sum(estimate_cycles(job, tb) for job in accepted)
        tb["timeout_cycles"] = 2 * total + tb.get("reset_at_cycle", 0) + 50000

    for job in jobs:
        if job["status"] != "refused" and job["out_base"] + 8 * job["points"] > ADDRESS_LIMIT:
            raise CaseError(f"job {job['index']}: records run past the 40-bit address space")
    check_output_overlap(jobs)

    check_expectations(case, jobs, pairs)
    write_outputs(out, memory, jobs, tb, errors)
    return jobs, pairs


def check_output_overlap(jobs):
    """Records written over a frame line would change what a later job reads, and the model
    would not know."""
    running = [job for job in jobs if job["status"] != "refused"]
    for writer in running:
        start, end = writer["out_base"], writer["out_base"] + 8 * writer["points"]
        for reader in running:
            for base in (reader["ref_base"], reader["search_base"]):
                pitch, size = reader["pitch"], 2 * reader["samples"]
                first = max(0, (start - base - size) // pitch)
                last = min(reader["lines"] - 1, (end - base) // pitch)
                for line in range(first, last + 1):
                    line_start = base + line * pitch
                    if line_start < end and line_start + size > start:
                        raise CaseError(f"job {writer['index']} writes its records over line "
                                        f"{line} of a frame of job {reader['index']}")


def listed(value):
    if value is None:
        return []
    return value if isinstance(value, list) else [value]


def response_code(error):
    code = int(error.get("resp", 2))
    if code not in (1, 2, 3):
        raise CaseError(f"error response {code}: the errors are EXOKAY (1), SLVERR (2) and "
                        "DECERR (3)")
    return code


def check_first_reader(jobs, target, address):
    """The error fires once, so no earlier job may read its address."""
    for job in jobs[:target + 1]:
        if job["status"] == "refused":
            continue
        for base in (job["ref_base"], job["search_base"]):
            offset = address - base
            inside = (0 <= offset < job["lines"] * job["pitch"]
                      and offset % job["pitch"] < 2 * job["samples"])
            if inside and job["index"] < target:
                raise CaseError(f"job {job['index']} reads the read error address first")
            if inside and job["index"] == target:
                return
    raise CaseError("the read error address is not read by its job")


def check_expectations(case, jobs, pairs):
    """Confirm that the frames produce the situations the case was designed for."""
    expect = case.get("expect", {})
    problems = []
    for peak in expect.get("peaks", []):
        job = jobs[peak["job"]]
        tracking = pairs[job["pair"]]["tracking"]
        i, j = peak["point"]
        point = j * tracking.columns + i
        for name, values in (("a", tracking.a), ("b", tracking.b)):
            if name in peak and int(values[point]) != peak[name]:
                problems.append(f"job {job['index']} point {i},{j}: peak {name} is "
                                f"{int(values[point])}, designed {peak[name]}")
        fields = model.decode_record(job["records"][point])
        for name in ("valid", "edge_axial", "edge_lateral", "zero_energy", "out_of_frame"):
            if name in peak and bool(fields[name]) != peak[name]:
                problems.append(f"job {job['index']} point {i},{j}: {name} is {fields[name]}")
        for name in ("ncc", "axial", "lateral"):
            if name in peak and int(fields[name]) != peak[name]:
                problems.append(f"job {job['index']} point {i},{j}: {name} is {fields[name]}")
        if "ties" in peak and int(tracking.tie_count()[point]) != peak["ties"]:
            problems.append(f"job {job['index']} point {i},{j}: "
                            f"{tracking.tie_count()[point]} candidates at the maximum")
    for name, minimum in expect.get("counts", {}).items():
        got = sum(count_condition(job, pairs[job["pair"]]["tracking"], name)
                  for job in jobs if "records" in job)
        if got < minimum:
            problems.append(f"{name}: {got} points, designed for at least {minimum}")
    if problems:
        raise CaseError("case does not meet its design:\n  " + "\n  ".join(problems))


def count_condition(job, tracking, name):
    fields = model.decode_record(job["records"])
    if name not in fields and name not in ("ties", "in_frame", "flat_lateral", "saturated"):
        raise CaseError(f"unknown count {name}")
    if name == "ties":
        return int(np.sum(tracking.tie_count() > 1))
    if name == "in_frame":
        return int(np.sum(~fields["out_of_frame"]))
    if name == "flat_lateral":
        return int(np.sum(~fields["edge_lateral"] & (fields["lateral"] == 0)
                          & (tracking.tie_count() > 1)))
    if name == "saturated":
        return int(np.sum(fields["ncc"] == 0x7FFF))
    return int(np.sum(fields[name]))


def write_outputs(out, memory, jobs, tb, errors):
    out.mkdir(parents=True, exist_ok=True)
    memory.write(out / "memory.hex")
    with open(out / "jobs.txt", "w") as handle:
        for job in jobs:
            if job.get("reset_before"):
                handle.write("reset\n")
            handle.write(f"job {job['index']:x} {job['ref_base']:x} {job['search_base']:x} "
                         f"{job['out_base']:x} {job['pitch']:x} {job['lines']:x} "
                         f"{job['samples']:x} {job['threshold'] & 0xFFFF:04x} {job['tag']:02x} "
                         f"{STATUS_TOKENS[job['status']]}\n")
    with open(out / "expected.txt", "w") as handle:
        for job in jobs:
            if job["status"] == 0:
                lines = [f"rec {job['index']:x} {index:x} {int(record):016x}\n"
                         for index, record in enumerate(job["records"])]
                handle.writelines(lines)
    with open(out / "tb.cfg", "w") as handle:
        for key, value in tb.items():
            handle.write(f"{key} {value}\n")
        for key, value in errors:
            handle.write(f"{key} {value}\n")


def summary(jobs, pairs):
    for job in jobs:
        if "records" not in job:
            print(f"job {job['index']}: {job['status']}")
            continue
        tracking = pairs[job["pair"]]["tracking"]
        fields = model.decode_record(job["records"])
        print(f"job {job['index']}: {job['lines']} x {job['samples']}, {job['points']} points, "
              f"{int(np.sum(~fields['out_of_frame']))} in frame, "
              f"{int(np.sum(fields['valid']))} valid, "
              f"{int(np.sum(fields['zero_energy']))} zero energy, "
              f"{int(np.sum(fields['edge_axial']))}/{int(np.sum(fields['edge_lateral']))} "
              f"axial/lateral edge, {int(np.sum(tracking.tie_count() > 1))} ties, "
              f"status {job['status']}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case")
    parser.add_argument("--out", required=True, type=Path)
    args = parser.parse_args()
    try:
        jobs, pairs = build(load_case(args.case), args.out)
    except CaseError as error:
        print(f"gen: {args.case}: {error}", file=sys.stderr)
        return 1
    summary(jobs, pairs)
    return 0


if __name__ == "__main__":
    sys.exit(main())
