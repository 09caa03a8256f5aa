#!/usr/bin/env python3
"""Beamformer case generator with the reference model resized to a reduced build."""

import argparse
import functools
import inspect
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
import pst_bf_model as model  # noqa: E402

SIZE_NAMES = ("ELEMENTS", "BAND_SAMPLES", "WINDOW_WORDS", "MAX_LINES", "MAX_SAMPLES")


def with_defaults(function, **defaults):
    """The function with new defaults for the named arguments that a call leaves out."""
    names = list(inspect.signature(function).parameters)

    @functools.wraps(function)
    def wrapped(*args, **kwargs):
        for name, value in defaults.items():
            if names.index(name) >= len(args):
                kwargs.setdefault(name, value)
        return function(*args, **kwargs)

    return wrapped


def resize(sizes):
    elements = sizes["ELEMENTS"]
    band_samples = sizes["BAND_SAMPLES"]
    window_max = model.WORD_SAMPLES * sizes["WINDOW_WORDS"]
    limits = {"max_lines": sizes["MAX_LINES"], "max_samples": sizes["MAX_SAMPLES"],
              "window_max": window_max}

    model.ELEMENTS = elements
    model.BAND_SAMPLES = band_samples
    model.WINDOW_MAX = window_max
    model.MAX_LINES = sizes["MAX_LINES"]
    model.MAX_SAMPLES = sizes["MAX_SAMPLES"]

    # The model's functions take the full sizes as default arguments, bound when they were defined
    model.records = with_defaults(model.records, elements=elements)
    model.window_start = with_defaults(model.window_start, band_samples=band_samples)
    model.beamform = with_defaults(model.beamform, elements=elements, band_samples=band_samples)
    model.delay_and_sum = with_defaults(model.delay_and_sum, elements=elements)
    model.push_refusals = with_defaults(model.push_refusals, sizes=limits)


def parse_sizes(words):
    sizes = {}
    for word in words:
        name, _, value = word.partition("=")
        if name in SIZE_NAMES:
            sizes[name] = int(value)
    missing = [name for name in SIZE_NAMES if name not in sizes]
    if missing:
        raise SystemExit(f"bf_reduced: no size given for {', '.join(missing)}")
    if sizes["BAND_SAMPLES"] < 16 or sizes["BAND_SAMPLES"] & (sizes["BAND_SAMPLES"] - 1):
        raise SystemExit("bf_reduced: BAND_SAMPLES must be a power of two of at least 16")
    return sizes


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sizes", required=True, help="NAME=VALUE words of the reduced build")
    args, rest = parser.parse_known_args()
    resize(parse_sizes(args.sizes.split()))

    # The generator reads the model through its module, so it sees the new sizes
    import bf_gen
    sys.argv = ["bf_gen.py"] + rest
    return bf_gen.main()


if __name__ == "__main__":
    sys.exit(main())
