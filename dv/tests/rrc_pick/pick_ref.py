"""Earliest valid session under the modular time order."""

TS_BITS = 40
TS_MASK = (1 << TS_BITS) - 1
HALF = 1 << (TS_BITS - 1)


def is_earlier(a, b):
    return ((a - b) & TS_MASK) >= HALF


def earliest(valid, times):
    """The session that no valid session precedes, lowest index first. Defined when
    every valid time lies within 2^39 - 1 ticks of every other."""
    sessions = [s for s, v in enumerate(valid) if v]
    for s in sessions:
        if not any(is_earlier(times[o], times[s]) for o in sessions):
            return s
    return None


def tree(valid, times):
    """The manual's order for any set: pairs (0, 1), (2, 3), (4, 5), (6, 7), then the
    winners in the same way, the right entry winning only if valid and earlier."""
    entries = [(valid[s] if s < len(valid) else 0, s, times[s] if s < len(times) else 0)
               for s in range(8)]
    while len(entries) > 1:
        merged = []
        for left, right in zip(entries[0::2], entries[1::2]):
            if right[0] and (not left[0] or is_earlier(right[2], left[2])):
                merged.append(right)
            else:
                merged.append(left)
        entries = merged
    return entries[0]
