"""The fixed-point tracker model, loaded from its shared library."""

import ctypes

GAIN_ONE = 16384
LINE_NONE = 4095
BINS = 40
CENTER = 20

_lib = None


def load(path):
    global _lib
    _lib = ctypes.CDLL(path)
    _lib.egb_trk_new.restype = ctypes.c_void_p
    _lib.egb_trk_delete.argtypes = [ctypes.c_void_p]
    _lib.egb_trk_reset.argtypes = [ctypes.c_void_p]
    _lib.egb_trk_begin.argtypes = [ctypes.c_void_p, ctypes.c_int] + [ctypes.c_uint32] * 4
    _lib.egb_trk_feed.argtypes = [ctypes.c_void_p] + [ctypes.c_int] * 5 + [ctypes.c_uint32] * 3
    _lib.egb_trk_gain.argtypes = [ctypes.c_void_p, ctypes.POINTER(ctypes.c_uint32)]
    _lib.egb_trk_log.argtypes = [ctypes.c_uint32]
    _lib.egb_trk_log.restype = ctypes.c_uint32
    _lib.egb_trk_stray_escapes.argtypes = ([ctypes.c_int] + [ctypes.c_uint32] * 4 + [ctypes.c_int]
                                           + [ctypes.POINTER(ctypes.c_uint32)] * 3)
    _lib.egb_trk_stray_escapes.restype = ctypes.c_uint64


def log_value(value):
    return _lib.egb_trk_log(value)


def stray_escapes(cfg, pairs):
    """The gain of a frame of stable pairs, and the number of stray stable samples, one of every
    luma and mu0 counted ahead of the frame, that leave that gain unchanged."""
    array = ctypes.c_uint32 * len(pairs)
    luma = array(*(pair[0] for pair in pairs))
    mean = array(*(pair[1] for pair in pairs))
    gain = ctypes.c_uint32()
    missed = _lib.egb_trk_stray_escapes(cfg["en"], cfg["maj"], cfg["dead"], cfg["lo"], cfg["hi"],
                                        len(pairs), luma, mean, ctypes.byref(gain))
    return gain.value, missed


class Tracker:
    def __init__(self):
        self.handle = ctypes.c_void_p(_lib.egb_trk_new())

    def __del__(self):
        if _lib is not None and self.handle:
            _lib.egb_trk_delete(self.handle)

    def reset(self):
        _lib.egb_trk_reset(self.handle)

    def begin(self, cfg):
        _lib.egb_trk_begin(self.handle, cfg["en"], cfg["maj"], cfg["dead"], cfg["lo"], cfg["hi"])

    def feed(self, sof, eof, cut, stable, parity, line, luma, mean):
        _lib.egb_trk_feed(self.handle, sof, eof, cut, stable, parity, line, luma, mean)

    def gains(self):
        values = (ctypes.c_uint32 * 3)()
        _lib.egb_trk_gain(self.handle, values)
        return tuple(values)
