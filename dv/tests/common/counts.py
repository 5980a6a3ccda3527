from scipy.stats import binom

# chance that a design meeting the target fails the reduced count
FALSE_FAIL = 0.01


def reduced_bound(rate, frames, full_frames):
    """Lowest share of frames that passes a run of `frames`. The full count is held to the
    target itself; a reduced count passes every share that a design meeting the target
    reaches with probability over 1 - FALSE_FAIL."""
    if frames >= full_frames:
        return rate
    least = 0
    while binom.cdf(least, frames, rate) < FALSE_FAIL:
        least += 1
    return least / frames
