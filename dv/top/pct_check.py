#!/usr/bin/env python3
"""Check the exact-scan percentiles against NumPy percentiles of the exported records.

records.csv: interval, stream, latency (64.16 fixed point), bin
scan.csv:    interval, stream, percentile, q (0.24), count, bin
"""
import argparse
import sys

import numpy as np

OVERFLOW = 961


def bins_of(latency_fixed):
    ns = latency_fixed.astype(np.float64) / 65536.0
    out = np.empty(len(ns), dtype=np.int64)
    under = ns < 1.0
    over = ns >= 2.0**30
    mid = ~(under | over)
    out[under] = 0
    out[over] = OVERFLOW
    out[mid] = 1 + np.floor(32.0 * np.log2(ns[mid])).astype(np.int64)
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("records")
    parser.add_argument("scan")
    opts = parser.parse_args()

    records = np.loadtxt(opts.records, delimiter=",", dtype=np.int64, ndmin=2)
    scan = np.loadtxt(opts.scan, delimiter=",", dtype=np.int64, ndmin=2)
    checks = failures = 0

    if records.size:
        recomputed = bins_of(records[:, 2])
        wrong = np.nonzero(recomputed != records[:, 3])[0]
        checks += 1
        if len(wrong):
            failures += 1
            for row in wrong[:10]:
                print(f"record bin {records[row, 3]} for latency {records[row, 2] / 65536.0:.6f} ns, "
                      f"numpy bin {recomputed[row]}")

    for interval, stream, pct, q, count, scan_bin in scan:
        if records.size:
            mask = (records[:, 0] == interval) & (records[:, 1] == stream)
            latencies = records[mask, 2]
        else:
            latencies = np.empty(0, dtype=np.int64)
        checks += 1
        if len(latencies) != count:
            failures += 1
            print(f"interval {interval} stream {stream}: {len(latencies)} records, scan count {count}")
            continue
        if count == 0:
            continue
        value = np.percentile(latencies, q * 100.0 / 2**24, method="inverted_cdf")
        numpy_bin = int(bins_of(np.array([value], dtype=np.int64))[0])
        ordered = np.sort(bins_of(latencies))
        rank_index = -(-int(q) * int(count) // 2**24)
        exact_bin = int(ordered[max(rank_index, 1) - 1])
        checks += 1
        if numpy_bin != scan_bin or exact_bin != scan_bin:
            failures += 1
            print(f"interval {interval} stream {stream} p{pct}: scan bin {scan_bin}, numpy bin {numpy_bin}, "
                  f"rank-rule bin {exact_bin}")

    print(f"numpy percentile check: {checks} checks, {failures} failures")
    return 1 if failures or checks == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
