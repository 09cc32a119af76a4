#!/usr/bin/env python3
"""Worst-case unload of records through one pipeline's output queue with the port shared three ways.

It checks the raw unload charges of admission in the register package, by N and by the smallest N
of the mix, behind a queue kept full of its costliest content with the histogram share off and on,
and after a raw 8192-point unload. Run it from the repository root.
"""

import argparse
import bisect
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "dma"))
import raw_unload  # noqa: E402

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

# Charged raw unload by share, log2(smallest N) and log2(N), from the register package
TABLES = raw_unload.package_tables()


def charge(share, log2m, log2n):
    return TABLES[share][log2m - 6][log2n - 6]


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
                own = charge("off", log2n, log2n)
            else:
                own = n_points // 8 + HDR_BEATS
            # Charge that the leading frame needs for the follower to end as if unstalled
            need = end - lead_start - gap - own
            lead = charge("off", log2n, 13)
            rows.append((need - lead, need, lead, "raw" if raw else f"trace P={p_points}",
                         n_points))
    return rows


def content_case(share, log2m, log2n):
    """A raw frame of 2^log2n points behind a queue kept full of the costliest content.

    The queue first fills with the kind of the content that fills alone. Then it takes the
    draining kind whenever the queue stays full without the filling one, until more than two
    queues of records have passed. Each record comes at its frame spacing and after its stages.
    Returns the raw unload and the queue's fill before it.
    """
    per_grant, _ = raw_unload.TERMS[share]
    _, content = raw_unload.queue_content(log2m, per_grant)
    queue = Queue(share == "on")
    fill = content[0][0]
    drain = content[-1][0]
    begin = end = -(10 ** 6)
    passed = 0

    def next_start(kind):
        return max(0, begin + kind.spacing, end + raw_unload.gap(kind.log2n))

    def occupancy(time):
        queue.drain_until(len(queue.enq))
        return bisect.bisect_right(queue.enq, time) - bisect.bisect_right(queue.deq, time)

    # Fill with the filling kind alone
    for _ in range(4 * QUEUE_BEATS):
        start = next_start(fill)
        if occupancy(start) >= QUEUE_BEATS - fill.beats:
            break
        begin, end = unload(queue, start, not fill.p_points, 1 << fill.log2n, fill.p_points)

    # Keep it full, with the draining kind wherever the queue allows
    while passed < 2 * QUEUE_BEATS:
        kind = drain if occupancy(next_start(drain)) >= QUEUE_BEATS - fill.beats else fill
        begin, end = unload(queue, next_start(kind), not kind.p_points, 1 << kind.log2n,
                            kind.p_points)
        passed += kind.beats

    # The measured raw frame after its stages
    start = end + raw_unload.gap(log2n)
    held = occupancy(start)
    first, last = unload(queue, start, 1, 1 << log2n, 0)
    return last - first, held


def content_cases():
    """Every raw N behind its smallest N's costliest content, histogram share off and on.

    Each row gives the unload, its charge less the part that covers a trace frame after it, and
    the case.
    """
    rows = []
    for share in ("off", "on"):
        per_grant, phase = raw_unload.TERMS[share]
        for log2m in range(6, 14):
            follower = max(0, raw_unload.trace_wait(log2m, per_grant, phase))
            worst = None
            for log2n in range(log2m, 14):
                took, held = content_case(share, log2m, log2n)
                limit = charge(share, log2m, log2n) - follower
                rows.append((took - limit, took, limit, share, log2m, log2n, held))
                if worst is None or took - limit > worst[0]:
                    worst = rows[-1]
            print(f"unload_model: share {share}, N_min {1 << log2m}: closest raw unload "
                  f"{worst[1]} of {worst[2]} at N {1 << worst[5]}, {worst[6]} beats held before it")
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.parse_args()
    alone = charge("off", 13, 13)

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

    contents = content_cases()
    closest = max(contents)
    print(f"unload_model: {len(contents)} raw unloads behind full queues, closest {closest[1]} "
          f"cycles of {closest[2]} (N {1 << closest[5]}, N_min {1 << closest[4]}, share "
          f"{closest[3]})")

    ok = end - start <= alone and worst[0] <= 0 and closest[0] <= 0
    print(f"unload_model: the charges {'cover' if ok else 'do not cover'} the unload alone "
          f"({end - start} of {alone}), every follower and every full queue")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
