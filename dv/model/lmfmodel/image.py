import numpy as np

WORD_BYTES = 4
BEAT_BYTES = 64
WORDS_PER_BEAT = BEAT_BYTES // WORD_BYTES
PAGE_ROWS = 4


class HostImage:
    """Host memory as 32-bit little-endian words, in 512-bit beats from a base address.

    The hex form is the one $readmemh reads into reg [511:0] mem[]: one beat per line,
    word 15 first, and an @ line with the beat index wherever a run of beats starts.
    """

    def __init__(self, base, size):
        if base % BEAT_BYTES or size % BEAT_BYTES:
            raise ValueError("image base and size must be multiples of 64 bytes")
        self.base = base
        self.words = np.zeros(size // WORD_BYTES, dtype=np.uint32)

    @property
    def size(self):
        return self.words.size * WORD_BYTES

    def _word_index(self, address, count):
        if address % WORD_BYTES:
            raise ValueError(f"address {address:#x} is not word aligned")
        index = (address - self.base) // WORD_BYTES
        if index < 0 or index + count > self.words.size:
            raise ValueError(f"{count} words at {address:#x} fall outside the image")
        return index

    def write_words(self, address, values):
        values = np.asarray(values, dtype=np.uint64)
        if values.size and values.max() >> 32:
            raise ValueError("value does not fit in a 32-bit word")
        index = self._word_index(address, values.size)
        self.words[index:index + values.size] = values

    def read_words(self, address, count):
        index = self._word_index(address, count)
        return self.words[index:index + count].astype(np.uint64)

    def beats(self):
        return self.words.reshape(-1, WORDS_PER_BEAT)

    def save_hex(self, path, skip_zero=True):
        beats = self.beats()
        keep = beats.any(axis=1) if skip_zero else np.ones(len(beats), dtype=bool)
        lines = []
        previous = -2
        for index in np.flatnonzero(keep):
            if index != previous + 1:
                lines.append(f"@{index:x}")
            lines.append(beat_to_hex(beats[index]))
            previous = index
        with open(path, "w") as handle:
            handle.write("\n".join(lines) + "\n")

    def load_hex(self, path):
        beats = self.beats()
        for index, value in read_hex(path):
            beats[index] = hex_to_beat(value)


def beat_to_hex(beat_words):
    return "".join(f"{int(word):08x}" for word in reversed(beat_words))


def hex_to_beat(text):
    text = text.rjust(BEAT_BYTES * 2, "0")
    return np.array([int(text[-8 * (k + 1):len(text) - 8 * k], 16) for k in range(WORDS_PER_BEAT)],
                    dtype=np.uint32)


def read_hex(path):
    """(beat index, hex text) pairs of a $readmemh or $writememh file."""
    index = 0
    with open(path) as handle:
        for line in handle:
            line = line.split("//")[0].strip()
            for token in line.split():
                if token.startswith("@"):
                    index = int(token[1:], 16)
                else:
                    yield index, token.replace("_", "")
                    index += 1


def limb_rows(limb, lanes=256):
    """Scratchpad rows of one limb, row j holding words j*lanes to j*lanes + lanes - 1."""
    return np.asarray(limb).reshape(-1, lanes)


def limb_pages(limb, lanes=256):
    return limb_rows(limb, lanes).reshape(-1, PAGE_ROWS, lanes)
