#!/usr/bin/env python3
"""Worst-case unload of records through one pipeline's output queue with the port shared three ways.

The raw unload charges that it checks are those of admission with the histogram share off, by N
and by the smallest N of the mix. The share adds the histogram bursts, which this model counts only
in the draining time.
"""

import argparse
import sys

QUEUE_BEATS = 2048
BURST_BEATS = 16
PAGE_BYTES = 4096
BEAT_BYTES = 16
HDR_BEATS = 4
# While a queue holds a ready burst, each of the two other sources sends at most one burst of
# 16 beats between two of its bursts
OTHERS_CYCLES = 2 * BURST_BEATS
# With the histogram share on, a histogram burst of 16 beats follows at most every 16 grants of the
# three other sources
HIST_EVERY = 16

# Charged raw unload by log2(smallest N) and log2(N), histogram share off
RAW_UNLOAD = {
    6: {6: 300, 7: 406, 8: 650, 9: 1065, 10: 1975, 11: 3531, 12: 6916, 13: 9736},
    7: {7: 319, 8: 516, 9: 837, 10: 1560, 11: 2742, 12: 5377, 13: 8197},
    8: {8: 451, 9: 721, 10: 1342, 11: 2319, 12: 4545, 13: 7365},
    9: {9: 600, 10: 1167, 11: 2037, 12: 4050, 13: 6869},
    10: {10: 1144, 11: 1991, 12: 3958, 13: 6778},
    11: {11: 1968, 12: 3911, 13: 6731},
    12: {12: 3888, 13: 6708},
    13: {13: 6696},
}


def bursts_of(payload_beats):
    """Burst lengths of one record: payload from slot offset 64, cut at 16 beats and 4 KB, header last."""
    lengths = []
    addr = 64
    left = payload_beats
    while left:
        room = (PAGE_BYTES - addr % PAGE_BYTES) // BEAT_BYTES
        count = min(BURST_BEATS, left, room)
        lengths.append(count)
        addr += BEAT_BYTES * count
        left -= count
    lengths.append(HDR_BEATS)
    return lengths


class Queue:
    """One pipeline queue; the beats enter in order and leave in bursts at the worst pace."""

    def __init__(self, share=False):
        self.enq = []
        self.deq = []
        self.bursts = []
        self.next_burst = 0
        self.last_end = -(10 ** 9)
        self.share = share
        self.grants = 0

    def drain_until(self, beats):
        """Schedule bursts until `beats` beats have left, if their beats have entered."""
        while len(self.deq) < beats and self.next_burst < len(self.bursts):
            first, count = self.bursts[self.next_burst]
            if first + count > len(self.enq):
                return
            ready = self.enq[first + count - 1] + 1
            start = max(self.last_end, ready) + OTHERS_CYCLES
            if self.share:
                # Count this grant and the two before it, and put a histogram burst after every 16
                self.grants += 3
                if self.grants >= HIST_EVERY:
                    self.grants -= HIST_EVERY
                    start += BURST_BEATS
            self.deq.extend(start + k + 1 for k in range(count))
            self.last_end = start + count
            self.next_burst += 1

    def room_time(self, index):
        """Cycle from which beat `index` finds room in the queue."""
        if index < QUEUE_BEATS:
            return 0
        self.drain_until(index - QUEUE_BEATS + 1)
        return self.deq[index - QUEUE_BEATS]


def unload(queue, start, raw, n_points, p_points):
    """Run one unload from cycle `start`; return its first and last cycle."""
    payload = n_points // 2 if raw else p_points // 8
    beats = payload + HDR_BEATS
    first = len(queue.enq)
    for count in bursts_of(payload):
        queue.bursts.append((first, count))
        first += count
    time = start
    if raw:
        # One beat a cycle, each waiting for room
        begin = time
        for _ in range(beats):
            time = max(time, queue.room_time(len(queue.enq)))
            queue.enq.append(time)
            time += 1
        return begin, time
    # A trace frame starts only when its whole record fits, then takes a row a cycle
    time = max(time, queue.room_time(len(queue.enq) + beats - 1))
    begin = time
    for k in range(beats):
        queue.enq.append(time + min(k, n_points // 8))
    return begin, time + n_points // 8 + HDR_BEATS


def stages_between(log2n):
    """Shortest time from an unload's end to the next unload of a frame whose stage 2 waited for it."""
    stages = (log2n + 1) // 2
    return (stages - 1) * ((1 << log2n) // 8)


def follower_cases():
    """Each frame kind after a raw 8192-point unload on the same engine, starting from an empty queue.

    The mix holds both frames, so its smallest N is the follower's N. Each row gives the cycles that
    the leading frame's charge must cover and the charge that admission gives it.
    """
    rows = []
    for log2n in range(6, 14):
        n_points = 1 << log2n
        kinds = [(1, 0)] + [(0, 1 << lp) for lp in range(3, min(log2n, 12) + 1)]
        for raw, p_points in kinds:
            queue = Queue()
            lead_start, lead_end = unload(queue, 0, 1, 8192, 0)
            gap = stages_between(log2n)
            _, end = unload(queue, lead_end + gap, raw, n_points, p_points)
            if raw:
                own = RAW_UNLOAD[log2n][log2n]
            else:
                own = n_points // 8 + HDR_BEATS
            # Charge that the leading frame needs for the follower to end as if unstalled
            need = end - lead_start - gap - own
            charge = RAW_UNLOAD[log2n][13]
            rows.append((need - charge, need, charge, "raw" if raw else f"trace P={p_points}",
                         n_points))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.parse_args()
    alone = RAW_UNLOAD[13][13]

    queue = Queue()
    start, end = unload(queue, 0, 1, 8192, 0)
    queue.drain_until(len(queue.enq))
    print(f"unload_model: raw 8192 from an empty queue, unload {end - start} cycles, "
          f"last beat out after {queue.deq[-1] - start}")

    rows = follower_cases()
    worst = max(rows)
    print(f"unload_model: {len(rows)} follower kinds, closest needs {worst[1]} cycles of a charge "
          f"of {worst[2]} ({worst[3]} at {worst[4]} points)")

    # Draining: stages 2 to 7 at their longest, 1,024 rows and a gap of 16 each, with the
    # histogram share off and on
    drains = []
    for share in (False, True):
        queue = Queue(share)
        unload(queue, 0, 1, 8192, 0)
        gap = 6 * (1024 + 16)
        lead_end = queue.enq[-1] + 1
        unload(queue, lead_end + gap, 1, 8192, 0)
        queue.drain_until(len(queue.enq))
        drains.append(queue.deq[-1])
        print(f"unload_model: raw 8192 behind another raw 8192 unload, histogram share "
              f"{'on' if share else 'off'}, last beat out {queue.deq[-1]} cycles after the first "
              f"unload started (draining bound 32768)")

    ok = end - start <= alone and worst[0] <= 0
    print(f"unload_model: the charges {'cover' if ok else 'do not cover'} the unload alone "
          f"({end - start} of {alone}) and every follower")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
