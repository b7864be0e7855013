from dataclasses import dataclass


@dataclass
class ExcludeClear:
    mask: int

    def line(self, build):
        return f"xclear {self.mask:x}"


@dataclass
class LogPop:
    def line(self, build):
        return "lpop"


@dataclass
class LogOverflowClear:
    def line(self, build):
        return "lclear"


@dataclass
class Capture:
    chan: int

    def line(self, build):
        return f"capture {self.chan:x}"


@dataclass
class HistRead:
    ram: int
    pair: int
    expected: int = None

    def line(self, build):
        text = f"hread {self.ram:x} {self.pair:x}"
        if self.expected is not None:
            text += f" {self.expected:016x}"
        return text


@dataclass
class HistWrite:
    ram: int
    pair: int
    word: int

    def line(self, build):
        return f"hwrite {self.ram:x} {self.pair:x} {self.word:016x}"
