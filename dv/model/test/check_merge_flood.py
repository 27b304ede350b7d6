#!/usr/bin/env python3
"""Independent check of the ADC model's OVERRUN flow control.

Replays the triggers that merge_flood offered through the rules of the
interface specification ("Trigger expander", "Records of a window", "Lanes,
feedback and merge") and compares the room it finds for each offer and the
feedback cycle of every record with what the model gave.
"""

import sys
from collections import deque

FEEDLINES = 4
TONES = 8
WINDOW = 240
WINDOW_DEPTH = 2
OVERRUN_DEPTH = 8
JOIN_OVERRUN_DEPTH = 8
MERGE_OVERRUN_LIMIT = 24
RECORD_START = 15  # lane entry of record p of a window: L + FE latency + join latency + p
GRANT_TO_LANE = 5
LANE_TO_FIFO = 20


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: check_merge_flood.py TRACE")
    offers = {}
    model_fb = []
    with open(sys.argv[1]) as trace:
        for line in trace:
            words = line.split()
            if words[0] == "offer":
                offers.setdefault(int(words[1]), []).append(tuple(map(int, words[2:5])))
            elif words[0] == "fb":
                model_fb.append(tuple(map(int, words[1:4])))
    last_cycle = max(cycle for cycle, _, _ in model_fb) + 1 if model_fb else 0

    window_end = [0] * FEEDLINES
    windows = [deque() for _ in range(FEEDLINES)]  # [acceptance, L, next record]
    overruns = [deque() for _ in range(FEEDLINES)]  # [acceptance, tones left]
    pointer = [3, 3]
    shot = 0
    window_entry = {}  # (feedline, cycle) -> shot entering the lane
    waiting = [deque() for _ in range(FEEDLINES)]  # (earliest entry, shot) of OVERRUN records
    granted = [0] * FEEDLINES
    entered_overrun = [0] * FEEDLINES
    entered = [0] * FEEDLINES
    left = [0] * FEEDLINES
    lane_entry = {}
    fifo = [deque() for _ in range(FEEDLINES)]
    merge_last = 3
    leaving = None
    fb = []
    errors = 0

    for cycle in range(last_cycle):
        # triggers, with room counted before this cycle's grant
        for f, start, taken in offers.get(cycle, []):
            room = len(windows[f]) < WINDOW_DEPTH and len(overruns[f]) < OVERRUN_DEPTH
            if room != bool(taken):
                errors += 1
                print(f"cycle {cycle} feedline {f}: room {int(room)}, model {taken}")
            if not taken:
                continue
            if start < window_end[f]:
                overruns[f].append([cycle, TONES])
            else:
                window_end[f] = start + WINDOW
                windows[f].append([cycle, (start + WINDOW - 1) // 4, 0])

        # one grant: window heads first, OVERRUN heads only with credit
        grant = None
        for k in range(1, FEEDLINES + 1):
            f = (pointer[0] + k) % FEEDLINES
            if windows[f] and windows[f][0][0] + 2 <= cycle:
                grant = (0, f)
                break
        if grant is None:
            for k in range(1, FEEDLINES + 1):
                f = (pointer[1] + k) % FEEDLINES
                credit = granted[f] - entered_overrun[f] < JOIN_OVERRUN_DEPTH
                if overruns[f] and overruns[f][0][0] + 2 <= cycle and credit:
                    grant = (1, f)
                    break
        if grant is not None:
            kind, f = grant
            pointer[kind] = f
            if kind == 0:
                head = windows[f][0]
                window_entry[(f, head[1] + RECORD_START + head[2])] = shot
                head[2] += 1
                if head[2] == TONES:
                    windows[f].popleft()
            else:
                head = overruns[f][0]
                waiting[f].append((cycle + GRANT_TO_LANE, shot))
                granted[f] += 1
                head[1] -= 1
                if head[1] == 0:
                    overruns[f].popleft()
            shot += 1

        # lane entries, OVERRUN records only below the occupancy limit
        for f in range(FEEDLINES):
            if (f, cycle) in window_entry:
                lane_entry[(f, cycle)] = window_entry.pop((f, cycle))
            elif (waiting[f] and waiting[f][0][0] <= cycle
                  and entered[f] - left[f] < MERGE_OVERRUN_LIMIT):
                lane_entry[(f, cycle)] = waiting[f].popleft()[1]
                entered_overrun[f] += 1

        # the merge: the record granted in the cycle before leaves now
        if leaving is not None:
            left[leaving] += 1
        leaving = None
        for f in range(FEEDLINES):
            if (f, cycle) in lane_entry:
                entered[f] += 1
            if (f, cycle - LANE_TO_FIFO) in lane_entry:
                fifo[f].append(lane_entry.pop((f, cycle - LANE_TO_FIFO)))
                fb.append((cycle, f, fifo[f][-1]))
        for k in range(1, FEEDLINES + 1):
            f = (merge_last + k) % FEEDLINES
            if fifo[f]:
                fifo[f].popleft()
                merge_last = leaving = f
                break

    if sorted(fb) != sorted(model_fb):
        missing = sorted(set(fb) - set(model_fb))
        extra = sorted(set(model_fb) - set(fb))
        errors += len(missing) + len(extra)
        for cycle, f, number in missing[:5]:
            print(f"shot {number} expected on fb_o[{f}] in cycle {cycle}, not given by the model")
        for cycle, f, number in extra[:5]:
            print(f"shot {number} on fb_o[{f}] in cycle {cycle} by the model, not expected")
    print(f"check_merge_flood: {len(fb)} records, {sum(len(v) for v in offers.values())} "
          f"offers, {errors} errors")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
