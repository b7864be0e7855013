import numpy as np

from .build import SAMPLE_RATE
from .plant import dbfs_amplitude

# the two kinds of broadband traffic: band edges in Hz and rms level in dBFS
DOCSIS_BAND = (108e6, 1794e6, -15.0)
FLAT_BAND = (5e6, 1800e6, -9.0)
BANDS = {"docsis": DOCSIS_BAND, "flat": FLAT_BAND}
BLOCK_LOG2 = 15
CACHE_KEYS = 64
# every channel of a 4-, 8- or 16-way build samples a subset of the residues modulo 16
DECIMATION = 16


def crossfade(fraction):
    # power-complementary weights of the falling and the rising block, flat at both ends
    angle = 0.5 * np.pi * (fraction - np.sin(2 * np.pi * fraction) / (2 * np.pi))
    return np.cos(angle), np.sin(angle)


class BlockNoise:
    """Band noise that never repeats. Block b is a random Fourier series of period 2B on its own
    seed, weighted up over the B samples before b * B and down over the B samples after it, so two
    independent blocks overlap at every instant and their weights keep the power constant. The
    level is the rms relative to a full-scale sine."""

    def __init__(self, low, high, level, seed, sample_rate=SAMPLE_RATE, block_log2=BLOCK_LOG2):
        self.block = 1 << block_log2
        self.period = 2 * self.block
        self.seed = int(seed)
        step = sample_rate / self.period
        self.first = max(1, int(np.ceil(low / step)))
        self.last = min(self.period // 2 - 1, int(np.floor(high / step)))
        self.bins = np.arange(self.first, self.last + 1)
        self.rms = dbfs_amplitude(level) / np.sqrt(2.0)
        self.spectra = {}
        self.values = {}
        self.phases = {}

    def spectrum(self, block):
        if block not in self.spectra:
            rng = np.random.default_rng([self.seed, block & 0xFFFFFFFF, block >> 32 & 0x7FFFFFFF])
            weights = rng.normal(size=len(self.bins)) + 1j * rng.normal(size=len(self.bins))
            # every block carries exactly the stated power
            weights *= self.rms / np.sqrt(np.sum(np.abs(weights) ** 2) / 2.0)
            if len(self.spectra) > 8:
                self.spectra.pop(next(iter(self.spectra)))
            self.spectra[block] = weights
        return self.spectra[block]

    def _decimated(self, block, residue, delay):
        # the series of one block at instants residue + delay + 16 m, m = 0 .. Q - 1, from the
        # phased spectrum folded onto Q bins and one inverse FFT of Q points
        columns = self.period // DECIMATION
        rows = np.arange(self.first // columns, self.last // columns + 1)
        folded = np.zeros(rows.size * columns, dtype=complex)
        start = rows[0] * columns
        key = (residue, delay)
        if key not in self.phases:
            if len(self.phases) > CACHE_KEYS:
                self.phases.pop(next(iter(self.phases)))
            self.phases[key] = np.exp(2j * np.pi * self.bins * ((residue + delay) / self.period))
        folded[self.bins - start] = self.spectrum(block) * self.phases[key]
        folded = folded.reshape(rows.size, columns).sum(axis=0)
        return np.real(np.fft.ifft(folded)) * columns

    def _block_values(self, key, block):
        stored = self.values.setdefault(key, {})
        if block not in stored:
            stored[block] = self._decimated(block, *key)
        return stored[block]

    def sample(self, indices, delay, sample_rate):
        indices = np.asarray(indices, dtype=np.int64)
        result = np.zeros(len(indices))
        instants = indices + delay
        blocks = np.floor(instants / self.block).astype(np.int64)
        falling, rising = crossfade(instants / self.block - blocks)
        residues = indices % DECIMATION
        single = len(indices) and (residues == residues[0]).all()
        for residue in residues[:1] if single else np.unique(residues):
            chosen = np.arange(len(indices)) if single else np.flatnonzero(residues == residue)
            key = (int(residue), float(delay))
            offsets = (indices[chosen] - residue) // DECIMATION % (self.period // DECIMATION)
            owner = blocks[chosen]
            first, last = int(owner.min()), int(owner.max())
            values = np.stack([self._block_values(key, block) for block in range(first, last + 2)])
            row = owner - first
            result[chosen] = (falling[chosen] * values[row, offsets]
                              + rising[chosen] * values[row + 1, offsets])

            # the next call in time order starts in the last block of this one
            stored = self.values[key]
            for block in [block for block in stored if block < last]:
                del stored[block]
        while len(self.values) > CACHE_KEYS:
            self.values.pop(next(iter(self.values)))
        return result


def docsis_band(seed, **options):
    low, high, level = DOCSIS_BAND
    return BlockNoise(low, high, level, seed, **options)


def flat_band(seed, **options):
    low, high, level = FLAT_BAND
    return BlockNoise(low, high, level, seed, **options)
