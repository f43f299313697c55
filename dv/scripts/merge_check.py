#!/usr/bin/env python3
"""Cross-check a stored trace against a stable sort of the offered records.

Stimulus lines: cycle stream timestamp source flags (cycle and stream decimal, the rest hex).
Trace lines: index timestamp source flags (index decimal, the rest hex), in buffer order.
Blank lines and lines starting with '#' are ignored; any other line that does not parse fails.
"""

import argparse
import sys

import numpy as np

LOSS_MARKER_SOURCE = 0xFFFF


def parse(path, decimal_fields, width):
    rows = []
    bad = 0
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split()
            try:
                if len(fields) != width:
                    raise ValueError("expected %d fields" % width)
                row = [int(f, 10) if i < decimal_fields else int(f, 16)
                       for i, f in enumerate(fields)]
            except ValueError as error:
                bad += 1
                if bad <= 5:
                    print("%s:%d: cannot parse %r (%s)" % (path, number, text, error))
                continue
            rows.append(row)
    return rows, bad


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("stimulus")
    parser.add_argument("trace")
    parser.add_argument("--first-cycle", type=int, default=None,
                        help="ignore records offered before this cycle")
    parser.add_argument("--last-cycle", type=int, default=None,
                        help="ignore records offered after this cycle")
    parser.add_argument("--prefix", action="store_true",
                        help="accept a trace that is a prefix of the sorted records")
    args = parser.parse_args()

    stimulus, bad_stimulus = parse(args.stimulus, 2, 5)
    trace, bad_trace = parse(args.trace, 1, 4)
    failures = bad_stimulus + bad_trace

    if args.first_cycle is not None:
        stimulus = [r for r in stimulus if r[0] >= args.first_cycle]
    if args.last_cycle is not None:
        stimulus = [r for r in stimulus if r[0] <= args.last_cycle]

    # arrival order first, so that the stable sorts keep each stream's own order
    stimulus.sort(key=lambda r: r[0])
    cycle = np.array([r[0] for r in stimulus], dtype=np.int64)
    stream = np.array([r[1] for r in stimulus], dtype=np.int64)
    ts = np.array([r[2] for r in stimulus], dtype=np.uint64)
    source = np.array([r[3] for r in stimulus], dtype=np.uint64)
    flags = np.array([r[4] for r in stimulus], dtype=np.uint64)

    # a stream whose own timestamps fall would have records dropped as order errors
    for s in np.unique(stream):
        own = ts[stream == s]
        falls = int(np.count_nonzero(own[1:] < own[:-1]))
        if falls:
            print("stream %d: %d timestamps lower than their predecessor" % (s, falls))
            failures += 1

    order = np.argsort(stream, kind="stable")
    order = order[np.argsort(ts[order], kind="stable")]

    expected = np.stack([ts[order], source[order], flags[order]], axis=1) if len(order) else \
        np.zeros((0, 3), dtype=np.uint64)
    index = np.array([r[0] for r in trace], dtype=np.int64)
    seen = np.array([r[1:] for r in trace], dtype=np.uint64).reshape(-1, 3)

    if len(index) and not np.array_equal(index, np.arange(len(index))):
        print("trace indices are not 0..%d in order" % (len(index) - 1))
        failures += 1

    markers = int(np.count_nonzero(seen[:, 1] == LOSS_MARKER_SOURCE)) if len(seen) else 0
    if markers:
        print("trace holds %d loss markers" % markers)
        failures += 1

    length = min(len(seen), len(expected))
    differ = np.flatnonzero(np.any(seen[:length] != expected[:length], axis=1))
    if len(differ):
        first = int(differ[0])
        print("%d mismatches, first at trace index %d" % (len(differ), first))
        print("  expected ts=%016x src=%04x flags=%04x (stream %d, cycle %d)" %
              (expected[first][0], expected[first][1], expected[first][2],
               stream[order[first]], cycle[order[first]]))
        print("  seen     ts=%016x src=%04x flags=%04x" % tuple(int(v) for v in seen[first]))
        failures += 1
    if len(seen) > len(expected):
        print("trace has %d records beyond the %d offered" % (len(seen) - len(expected),
                                                             len(expected)))
        failures += 1
    if len(seen) < len(expected) and not args.prefix:
        print("trace is %d records short of the %d offered" % (len(expected) - len(seen),
                                                              len(expected)))
        failures += 1

    ties = int(np.count_nonzero(ts[order][1:] == ts[order][:-1])) if len(order) else 0
    print("offered %d records on %d streams, %d equal-timestamp neighbours" %
          (len(stimulus), len(np.unique(stream)), ties))
    for s in np.unique(stream):
        print("  stream %d: %d records" % (s, int(np.count_nonzero(stream == s))))
    print("trace %d records, %d compared, %d unparsed lines" % (len(seen), length,
                                                                bad_stimulus + bad_trace))
    print("merge order %s" % ("FAIL" if failures else "PASS"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
