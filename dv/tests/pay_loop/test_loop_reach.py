import os

import numpy as np

from loop_reach import frequency_reach, low_snr, main, phase_reach, run_frame

# frames a point; the suite runs the reduced count
FRAMES = int(os.environ.get("NPL_PAY_LOOP_FRAMES", "2"))


def test_follows_frequency_and_start_phase():
    rng = np.random.default_rng(11)
    for amplitude, reach in ((3.0, 2.0), (6.0, 3.0)):
        assert frequency_reach(rng, amplitude, FRAMES, step=reach, start=reach) >= reach
        assert phase_reach(rng, amplitude, FRAMES, reach / 2, step=30.0, start=60.0) >= 60.0


def test_loop_off_loses_turned_data():
    rng = np.random.default_rng(12)
    ok, _ = run_frame(rng, 0.3, 1 / 6, 6.0, 24.0, kp=0, ki=0)
    assert not ok


def test_low_snr_no_loss():
    rng = np.random.default_rng(13)
    for amplitude in (2.0, 6.0):
        errors, jitter, slips = low_snr(rng, amplitude, 5 * FRAMES, 0.5)
        assert errors == 0 and slips == 0
        assert jitter < 15.0


def test_reach_table(capsys):
    with capsys.disabled():
        main(FRAMES)
