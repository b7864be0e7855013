from dataclasses import dataclass

NUM_LANES = 32
FRAC_BITS = 4
GAIN_FRAC = 17
GAIN_BITS = 18
SKEW_BITS = 16
SKEW_FRAC = 16
SAMPLE_BITS = 16
PASS_BITS = 18
TAPS = (15133, -5938, 2606, -1052, 353, -87, 12)
TAP_FRAC = 14
DERIVATIVE_SHIFT = 10
SKEW_SHIFT = 20
SQUARE_SHIFT = 15
SECOND_SHIFT = 18
LATENCY = 29
INGRESS_LATENCY = 2
SAMPLE_RATE = 12.8e9


@dataclass(frozen=True)
class Build:
    channels: int = 16
    code_width: int = 12
    lanes: int = NUM_LANES

    def __post_init__(self):
        if self.lanes % self.channels:
            raise ValueError(f"{self.channels} channels do not divide {self.lanes} lanes")

    @classmethod
    def parse(cls, text):
        channels, width = (int(part) for part in text.split(","))
        return cls(channels=channels, code_width=width)

    @property
    def lanes_per_channel(self):
        return self.lanes // self.channels

    @property
    def sets(self):
        return self.channels + 1

    @property
    def tables(self):
        return self.lanes + self.lanes_per_channel

    @property
    def codes(self):
        return 1 << self.code_width

    @property
    def pairs(self):
        return self.codes // 2

    @property
    def mid_code(self):
        return 1 << (self.code_width - 1)

    @property
    def fine_bits(self):
        return self.code_width + FRAC_BITS + 1

    @property
    def gain_shift(self):
        return self.code_width + FRAC_BITS + 1

    @property
    def output_lsb(self):
        return 1 << (SAMPLE_BITS - self.code_width)

    @property
    def code_digits(self):
        return (self.code_width + 3) // 4

    @property
    def verify_cycles(self):
        return self.pairs + 8

    def __str__(self):
        return f"{self.channels},{self.code_width}"
