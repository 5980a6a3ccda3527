from . import channel, codec, crypto, frame, headers, pulse, rx, timing
from .frame import FrameConfig, build_chips

__all__ = ["channel", "codec", "crypto", "frame", "headers", "pulse", "rx", "timing", "FrameConfig", "build_chips"]
