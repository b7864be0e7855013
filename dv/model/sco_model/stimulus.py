from dataclasses import dataclass, field

import numpy as np

from .generation import Generation
from .tables import (VERIFY_MISMATCH, VERIFY_MONOTONE, VERIFY_PARITY, VERIFY_PASS,
                     VERIFY_WRITER)

# verify_e encoding of sco_pkg
VERIFY_CODES = {VERIFY_PASS: 0, VERIFY_WRITER: 1, VERIFY_PARITY: 2, VERIFY_MISMATCH: 3,
                VERIFY_MONOTONE: 4}


HEX_WORDS = {}


# hexadecimal words of a row, from a table where the values allow
def hex_words(values, digits):
    if digits not in HEX_WORDS:
        HEX_WORDS[digits] = [f"{value:0{digits}x}" for value in range(1 << (4 * min(digits, 4)))]
    table = HEX_WORDS[digits]
    if isinstance(values, np.ndarray) and values.dtype.kind in "iu" and values.size:
        row = values.tolist()
        if min(row) >= 0 and max(row) < len(table):
            return " ".join(map(table.__getitem__, row))
    return " ".join(f"{int(value):0{digits}x}" for value in values)


@dataclass
class Frame:
    valid: bool
    codes: np.ndarray
    overrange: int = 0
    token: bool = False

    def line(self, build):
        codes = hex_words(self.codes, build.code_digits)
        return f"frame {int(self.valid)} {int(self.token)} {self.overrange:0{build.lanes // 4}x} {codes}"


@dataclass
class Gen:
    generation: Generation

    def line(self, build):
        return self.generation.line(build)


@dataclass
class TableWrite:
    writer: int
    pair: int
    entries: tuple
    accepted: bool = None

    def line(self, build):
        text = f"twrite {self.writer:x} {self.pair:x} {self.entries[0]:03x} {self.entries[1]:03x}"
        if self.accepted is not None:
            text += f" {0 if self.accepted else 1}"
        return text


@dataclass
class TableRead:
    copy: int
    pair: int
    expected: tuple = None

    def line(self, build):
        return f"tread {self.copy:x} {self.pair:x} {self.expected[0]:03x} {self.expected[1]:03x}"


@dataclass
class TableClear:
    def line(self, build):
        return "tclear"


@dataclass
class TableVerify:
    result: str = None

    def line(self, build):
        if self.result is None:
            return "tverify"
        return f"tverify {VERIFY_CODES[self.result]:x}"


@dataclass
class TableLock:
    locked: bool

    def line(self, build):
        return f"tlock {int(self.locked)}"


@dataclass
class Flip:
    table: int
    entry: int
    bit: int

    def line(self, build):
        return f"flip {self.table:x} {self.entry:x} {self.bit:x}"


@dataclass
class Ready:
    ready: bool

    def line(self, build):
        return f"ready {int(self.ready)}"


@dataclass
class Reset:
    cycles: int

    def line(self, build):
        return f"reset {self.cycles}"


@dataclass
class Apb:
    write: bool
    address: int
    data: int = 0
    error: bool = None

    def line(self, build):
        return f"apb {int(self.write)} {self.address:04x} {self.data:08x} {int(self.error)}"


@dataclass
class StuckThreshold:
    threshold: int

    def line(self, build):
        return f"stuck {self.threshold}"


@dataclass
class OverrangeClear:
    def line(self, build):
        return "oclear"


@dataclass
class Comment:
    text: str

    def line(self, build):
        return f"# {self.text}"


@dataclass
class FrameBlock:
    codes: np.ndarray
    valid: np.ndarray
    overrange: np.ndarray

    def __len__(self):
        return len(self.valid)

    def line(self, build):
        digits = build.code_digits
        weights = np.left_shift(1, np.arange(build.lanes, dtype=object))
        lines = []
        for index in range(len(self.valid)):
            bits = int(np.dot(self.overrange[index].astype(object), weights))
            codes = " ".join(f"{int(code):0{digits}x}" for code in self.codes[index])
            lines.append(f"frame {int(self.valid[index])} 0 {bits:0{build.lanes // 4}x} {codes}")
        return "\n".join(lines)


@dataclass
class CfgSet:
    name: str
    value: int

    def line(self, build):
        return f"cfg {self.name} {self.value}"


@dataclass
class Ctrl:
    adapt_en: bool
    bypass_lut: bool
    bypass_ogain: bool
    bypass_skew: bool

    def line(self, build):
        return (f"ctrl {int(self.adapt_en)} {int(self.bypass_lut)} {int(self.bypass_ogain)} "
                f"{int(self.bypass_skew)}")


@dataclass
class SwReq:
    map_apply: bool = False
    lanemap: tuple = None
    commit: bool = False
    spare_commit: bool = False
    spare_chan: int = 0

    def line(self, build):
        lanemap = self.lanemap if self.lanemap is not None else range(build.channels)
        slots = " ".join(f"{int(chan):x}" for chan in lanemap)
        return (f"swreq {int(self.map_apply)} {int(self.commit)} {int(self.spare_commit)} "
                f"{self.spare_chan:x} {slots}")


@dataclass
class ShadowWrite:
    kind: int
    chan: int
    value: int

    def line(self, build):
        return f"shadow {self.kind} {self.chan:x} {self.value}"


@dataclass
class FaultClear:
    mask: int

    def line(self, build):
        return f"fclear {self.mask:x}"


@dataclass
class Expected:
    valid: np.ndarray
    tuser: list
    data: np.ndarray
    overrun: np.ndarray = field(default=None)
    counters: object = None

    def lines(self):
        data = np.asarray(self.data)
        whole = data.dtype.kind in "iu"
        if whole:
            data = data & 0xFFFF
        for index in range(len(self.valid)):
            if whole:
                words = hex_words(data[index], 4)
            else:
                words = " ".join(f"{int(value) & 0xFFFF:04x}" for value in self.data[index])
            yield f"{int(self.valid[index])} {self.tuser[index]:016x} {words}"


@dataclass
class ExpectedCounters:
    stuck: np.ndarray
    count: np.ndarray

    def stuck_words(self):
        weights = np.left_shift(1, np.arange(self.stuck.shape[1], dtype=np.int64))
        return (self.stuck.astype(np.int64) * weights).sum(axis=1)

    def lines(self):
        for word, counts in zip(self.stuck_words(), self.count):
            yield f"{int(word):08x} " + " ".join(f"{int(value):08x}" for value in counts)


HEX_CHARS = np.frombuffer(b"0123456789abcdef", dtype=np.uint8)
# four hexadecimal digits of every 16-bit value
HEX_TABLE = HEX_CHARS[(np.arange(1 << 16)[:, None] >> np.arange(12, -1, -4)) & 15]
SPACE = ord(" ")
NEWLINE = ord("\n")
# rows formatted at once, to keep the character arrays to a few MB
BLOCK_ROWS = 1 << 13
SHORT_RUN = 64


def hex_fits(values, digits):
    values = np.asarray(values)
    if values.dtype.kind not in "iub":
        return False
    return not values.size or (values.min() >= 0 and (digits >= 16 or values.max() < 1 << (4 * digits)))


def fixed_hex(values, digits):
    """Rows of non-negative integers as hexadecimal words of one width joined by single spaces,
    as a uint8 array of characters."""
    values = np.asarray(values).astype(np.uint64)
    if values.ndim == 1:
        values = values[:, None]
    rows, columns = values.shape
    groups = -(-digits // 4)
    words = [HEX_TABLE[(values >> np.uint64(16 * (groups - 1 - group))) & np.uint64(0xFFFF)]
             for group in range(groups)]
    chars = np.full((rows, columns, digits + 1), SPACE, dtype=np.uint8)
    chars[:, :, :digits] = np.concatenate(words, axis=2)[:, :, 4 * groups - digits:]
    return chars.reshape(rows, columns * (digits + 1))[:, :-1]


def text_block(fields):
    """Joins character arrays and constant strings column-wise into newline-ended lines."""
    rows = next(len(field) for field in fields if not isinstance(field, bytes))
    parts = []
    for field in fields:
        if isinstance(field, bytes):
            field = np.broadcast_to(np.frombuffer(field, dtype=np.uint8), (rows, len(field)))
        parts.append(field)
    parts.append(np.full((rows, 1), NEWLINE, dtype=np.uint8))
    return np.concatenate(parts, axis=1).tobytes().decode("ascii")


def frame_block(build, frames):
    # None where a frame does not fit the fixed layout, and the frames are then written one by one
    lanes = build.lanes
    try:
        codes = np.stack([frame.codes for frame in frames])
    except ValueError:
        return None
    flags = np.array([(int(frame.valid), int(frame.token)) for frame in frames], dtype=np.int64)
    overrange = np.array([frame.overrange for frame in frames])
    if codes.ndim != 2 or not np.isin(flags, (0, 1)).all():
        return None
    if not hex_fits(codes, build.code_digits) or not hex_fits(overrange, lanes // 4):
        return None
    return text_block([b"frame ", fixed_hex(flags, 1), b" ", fixed_hex(overrange, lanes // 4), b" ",
                       fixed_hex(codes, build.code_digits)])


def write_frames(out, build, frames):
    # a short run costs less line by line than as a block
    text = frame_block(build, frames) if len(frames) >= SHORT_RUN else None
    if text is None:
        text = "".join(frame.line(build) + "\n" for frame in frames)
    out.write(text)


def write_stimulus(path, build, commands, header=()):
    with open(path, "w") as out:
        for text in header:
            out.write(f"# {text}\n")
        frames = []
        for command in commands:
            if type(command) is Frame:
                frames.append(command)
                if len(frames) == BLOCK_ROWS:
                    write_frames(out, build, frames)
                    frames = []
                continue
            if frames:
                write_frames(out, build, frames)
                frames = []
            out.write(command.line(build) + "\n")
        if frames:
            write_frames(out, build, frames)


def expected_arrays(expected):
    # None unless every line has the fixed layout of whole data
    valid = np.asarray(expected.valid)
    data = np.asarray(expected.data)
    if data.dtype.kind not in "iu" or data.ndim != 2 or not data.shape[1] or len(data) < len(valid):
        return None
    if valid.dtype.kind not in "iub" or not np.isin(valid, (0, 1)).all():
        return None
    tuser = expected.tuser[:len(valid)]
    words = np.array(tuser)
    if words.dtype.kind not in "iu" and all(isinstance(word, (int, np.integer)) for word in tuser):
        # a list that mixes words from bit 63 up with smaller ones converts to float64
        try:
            words = np.array(tuser, dtype=np.uint64)
        except OverflowError:
            return None
    if words.shape != valid.shape or not hex_fits(words, 16):
        return None
    return valid.astype(np.int64), words.astype(np.uint64), data[:len(valid)]


def write_expected(path, expected, header=()):
    with open(path, "w") as out:
        for text in header:
            out.write(f"# {text}\n")
        arrays = expected_arrays(expected)
        if arrays is None:
            for line in expected.lines():
                out.write(line + "\n")
            return
        valid, tuser, data = arrays
        for first in range(0, len(valid), BLOCK_ROWS):
            rows = slice(first, first + BLOCK_ROWS)
            out.write(text_block([fixed_hex(valid[rows], 1), b" ", fixed_hex(tuser[rows], 16), b" ",
                                  fixed_hex(data[rows] & 0xFFFF, 4)]))


def write_counters(path, counters, header=()):
    with open(path, "w") as out:
        for text in header:
            out.write(f"# {text}\n")
        words = counters.stuck_words()
        counts = np.asarray(counters.count)
        fixed = (counts.ndim == 2 and counts.shape[1] and len(words) == len(counts)
                 and hex_fits(words, 8) and hex_fits(counts, 8))
        if not fixed:
            for line in counters.lines():
                out.write(line + "\n")
            return
        for first in range(0, len(words), BLOCK_ROWS):
            rows = slice(first, first + BLOCK_ROWS)
            out.write(text_block([fixed_hex(words[rows], 8), b" ", fixed_hex(counts[rows], 8)]))


def read_counters(path, lanes=32):
    stuck, count = [], []
    with open(path) as source:
        for line in source:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            word = int(fields[0], 16)
            stuck.append([(word >> lane) & 1 for lane in range(lanes)])
            count.append([int(value, 16) for value in fields[1:1 + lanes]])
    return (np.array(stuck, dtype=bool).reshape(-1, lanes),
            np.array(count, dtype=np.int64).reshape(-1, lanes))


def read_expected(path, lanes=32):
    valid, tuser, data = [], [], []
    with open(path) as source:
        for line in source:
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            valid.append(fields[0] == "1")
            tuser.append(int(fields[1], 16))
            words = np.array([int(word, 16) for word in fields[2:2 + lanes]], dtype=np.int64)
            data.append(np.where(words >= 0x8000, words - 0x10000, words))
    return np.array(valid, dtype=bool), tuser, np.array(data, dtype=np.int64).reshape(-1, lanes)


def read_stimulus(path):
    with open(path) as source:
        return [line.split() for line in source if line.strip() and not line.startswith("#")]
