import cocotb
import numpy as np
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time

from clean import CleanBench, FrameSpec
from common.scenarios import FIELDS, set_fields
from npl_model import frame, rx
from npl_model.headers import DEFS

SHORT_SETTINGS = [(DEFS.UNIT_TRK, FIELDS.TRK_FINE_PAIRS_LSB, FIELDS.TRK_FINE_PAIRS_W, 0),
                  (DEFS.UNIT_TRK, FIELDS.TRK_ZK_SKIP_LSB, FIELDS.TRK_ZK_SKIP_W, 0)]
# the SFD decision comes this many cycles after the last SFD symbol's z_k reaches the tracker
SFD_DECISION = 5
NPRE = 32
FORMATS = [(31, 2), (31, 3), (31, 4), (31, 5), (127, 2), (127, 3)]


async def strobe_cycles(dut, signal, seen):
    while True:
        await RisingEdge(signal)
        seen.append(get_sim_time("ns") / 16.0)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def zk_arrival_and_lock(dut):
    """Frames of 32 preamble symbols at +12 dB per pulse with the short-preamble settings, one a format.
    The z_k of the last SFD symbol reaches the tracker (NPRE + 8) P/8 cycles and at least ZK_ARRIVAL
    cycles after the first preamble chip (Preamble length), and the lock comes within the model's
    longest time from acq_det for the lock phase that the detection took, one slip included."""
    bench = CleanBench(dut)
    specs = []
    for index, (k, l_log2) in enumerate(FORMATS):
        gen = np.random.default_rng([5100, index])
        specs.append(FrameSpec(seed=5100 + index, k=k, l_log2=l_log2, n_pre=NPRE, n_sts=1,
                               length=int(gen.integers(0, 5)), offset_ppm=float(gen.choice((0.0, 20.0, -20.0))),
                               fraction=float(gen.uniform(0, 1))))
    code = frame.default_code(31)
    await bench.start(bench.spec_config(specs[0], code=code))
    await set_fields(bench.device, SHORT_SETTINGS)
    play = bench.play
    origin = []

    async def timed_play():
        await play()
        origin.append(get_sim_time("ns") / 16.0 - 1)

    bench.play = timed_play
    top = dut.u_b
    events = {name: [] for name in ("det", "lock", "sfd")}
    for name, signal in (("det", top.acq_det), ("lock", top.trk_lock), ("sfd", top.sfd_sfd_det)):
        cocotb.start_soon(strobe_cycles(dut, signal, events[name]))
    faults = []
    latencies = []
    for spec in specs:
        for seen in events.values():
            seen.clear()
        origin.clear()
        strong = []

        async def strong_at_lock():
            await RisingEdge(top.trk_lock)
            strong.append(int(top.u_trk.u_est.det_strong.value))

        watch = cocotb.start_soon(strong_at_lock())
        outcome, stimulus = await bench.run_spec(spec, code=frame.default_code(31) if spec.k == 31 else None)
        watch.cancel()
        period = spec.k << spec.l_log2
        built = frame.build_chips(stimulus.config)
        first_chip = origin[0] + (stimulus.arrival_chips - built.rmarker) / 8
        text = f"{spec.describe()}: {outcome.describe()}"
        if not (events["det"] and events["lock"] and events["sfd"] and strong):
            faults.append(f"{text}: detection, lock or SFD missing")
            continue
        latency = events["sfd"][0] - SFD_DECISION - first_chip - (NPRE + 8) * period / 8
        latencies.append(latency)
        # acq_det is taken by the tracker at the edge after its own rise
        lock = events["lock"][0] - events["det"][0] - 1
        phase = "consecutive" if strong[0] and NPRE >= (32 if spec.k == 31 else 48) else (
            "single, strong" if strong[0] else "single, not strong")
        bound = rx.lock_cycles_max(period, phase, slip=True)
        dut._log.info("%s; acq_det %.1f symbols after the first chip, %s, lock %d cycles later (longest %d), "
                      "last SFD z_k %.1f cycles after its symbol", text, (events["det"][0] - first_chip) / (period / 8),
                      phase, lock, bound, latency)
        if latency < rx.ZK_ARRIVAL:
            faults.append(f"{text}: z_k {latency:.1f} cycles after its symbol, under {rx.ZK_ARRIVAL}")
        if lock > bound:
            faults.append(f"{text}: lock {lock} cycles after acq_det, longest {bound} ({phase})")
    dut._log.info("z_k latency %.1f to %.1f cycles", min(latencies or [0]), max(latencies or [0]))
    assert not faults, " | ".join(faults)
