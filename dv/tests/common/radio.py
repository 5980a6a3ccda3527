import numpy as np
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotb.utils import get_sim_time

from npl_model import channel, frame, timing

LINE_DELAY_S = 60e-9

# fields of the radio word of the wrapper, most significant first
SYSTIME_BITS = slice(0, 40)
GAIN_BITS = slice(40, 46)
ACTIVE_BITS = slice(46, 47)
CHIP_BITS = slice(47, 63)
WEAK_LEVELS = str.maketrans("LH", "01")

# chips of a transmit port word, shared and never changed
_LANE_CHIPS = {}


def lane_chips(word):
    """Chip array, chip list and whether any chip is nonzero, of one tx_chip word."""
    entry = _LANE_CHIPS.get(word)
    if entry is None:
        chips = frame.from_codes(frame.unpack_lanes(word))
        chips.setflags(write=False)
        entry = _LANE_CHIPS[word] = (chips, chips.tolist(), bool(chips.any()))
    return entry


def field_value(bits):
    """Unsigned value of a slice of a binary string, or None while any bit is unknown."""
    try:
        return int(bits, 2)
    except ValueError:
        return None


class Side:
    """What one instance sends and when its clock edges fell."""

    def __init__(self, device, ppm, adc_width):
        self.device = device
        self.ppm = ppm
        self.adc_width = adc_width
        self.period_s = 1.0 / (timing.CHIP_RATE_HZ / 8 * (1 + ppm * 1e-6))
        self.edges = []
        self.tx_cycles = []
        self.frames = []
        self.framed_cycles = 0


class Radio:
    """Two npl_top instances joined by the channel model, one link each way.

    The chip in lane j of a cycle leaves at the rising edge that starts the cycle plus
    j eighths of a period, and a sample is taken the same way, so both ends use the
    convention of the interface manual with no offset of their own.
    """

    def __init__(self, dut, device_a, device_b, link_ab, link_ba, adc_width):
        self.dut = dut
        self.a = Side(device_a, link_ab.tx_ppm, adc_width)
        self.b = Side(device_b, link_ab.rx_ppm, adc_width)
        # keyed by the receiving end
        self.link = {"a": channel.Link(link_ba), "b": channel.Link(link_ab)}
        self.running = True

    def side(self, name):
        return self.a if name == "a" else self.b

    def adc_signals(self, name):
        return getattr(self.dut, f"adc_{name}_i"), getattr(self.dut, f"adc_{name}_q")

    async def run(self, name):
        """Per cycle of one instance: record its chips, then drive its converter inputs."""
        side = self.side(name)
        other = "b" if name == "a" else "a"
        incoming = self.link[name]
        outgoing = self.link[other]
        clock = side.device.clock
        radio_word = getattr(self.dut, f"radio_{name}")
        adc_i, adc_q = self.adc_signals(name)
        offsets = np.arange(8) / 8.0 * side.period_s
        width = side.adc_width
        rising = RisingEdge(clock)
        falling = FallingEdge(clock)
        settled = ReadOnly()
        while self.running:
            await rising
            now = get_sim_time("fs") * 1e-15
            await settled
            bits = str(radio_word.value).translate(WEAK_LEVELS)
            systime = field_value(bits[SYSTIME_BITS])
            side.edges.append((now, systime))
            chips_word = field_value(bits[CHIP_BITS]) or 0
            active = bool(field_value(bits[ACTIVE_BITS]))
            chips, _, any_chip = lane_chips(chips_word)
            if active or any_chip:
                side.tx_cycles.append((now, systime, active, chips_word))
                outgoing.push(now + offsets + LINE_DELAY_S, chips)
            code = field_value(bits[GAIN_BITS])
            if code is None:
                code = channel.GAIN_REFERENCE_CODE
            i_word, q_word = incoming.cycle_words(now, offsets, code, width)

            # inputs cannot change in the read-only phase, so they follow at the falling edge, written
            # at once because nothing samples them before the next rising edge
            await falling
            adc_i.value = Immediate(i_word)
            adc_q.value = Immediate(q_word)
            if len(side.edges) % 64 == 0:
                incoming.forget_before(now)
            if len(side.edges) > 200000:
                del side.edges[:100000]

    def systime_at(self, name, when_s):
        """Receiver system time in ticks at an absolute time, from the recorded edges."""
        edges = self.side(name).edges
        times = np.array([e[0] for e in edges])
        index = int(np.searchsorted(times, when_s, side="right")) - 1
        if index < 0 or edges[index][1] is None:
            raise ValueError("no edge recorded before that time")
        t_edge, systime = edges[index]
        return systime + (when_s - t_edge) / self.side(name).period_s * timing.TICKS_PER_CYCLE

    def transmissions(self, name):
        """Split the recorded tx cycles into frames: (first edge time, systime, chip array)."""
        side = self.side(name)
        for now, systime, active, word in side.tx_cycles[side.framed_cycles:]:
            current = side.frames[-1] if side.frames else None
            if current is None or now - current["last"] > 1.5 * side.period_s:
                current = {"start": now, "systime": systime, "chips": [], "last": now}
                side.frames.append(current)
            current["chips"].extend(lane_chips(word)[1])
            current["last"] = now
        side.framed_cycles = len(side.tx_cycles)
        return [dict(sent, chips=list(sent["chips"])) for sent in side.frames]
