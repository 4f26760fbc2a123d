from .regs import (LENGTH, MASK32, RECORD_CORRELATION, RECORD_OBSERVABLES, RECORD_STATUS,
                   RECORD_SYMBOL, u32)


class Record:
    """One output record: type, source, payload words and per-word masks."""

    __slots__ = ("type", "source", "words", "masks")

    def __init__(self, record_type, source, words, masks=None):
        self.type = record_type
        self.source = source
        self.words = [u32(w) for w in words]
        self.masks = list(masks) if masks is not None else [MASK32] * len(self.words)
        if len(self.words) != LENGTH[record_type] or len(self.masks) != len(self.words):
            raise ValueError("record length does not match its type")

    @property
    def length(self):
        return len(self.words)

    def header(self, sequence=0):
        return (self.type << 28 | self.source << 23 | self.length << 16
                | (sequence & 0xFFFF))

    def expect_line(self):
        """The record as one line of expect.txt."""
        fields = [f"{self.type:x}", f"{self.source:x}", f"{self.length:x}"]
        for word, mask in zip(self.words, self.masks):
            fields.append(f"{word:08x}" if mask == MASK32 else f"{word:08x}/{mask:08x}")
        return " ".join(fields)

    def matches(self, words):
        return all((a ^ b) & m == 0 for a, b, m in zip(self.words, words, self.masks))

    def __eq__(self, other):
        return (isinstance(other, Record) and self.type == other.type
                and self.source == other.source and self.words == other.words
                and self.masks == other.masks)

    def __repr__(self):
        return f"Record({self.expect_line()})"


def correlation(channel, period, position, tp, generation, data_index, pilot_index, sums):
    words = [
        (period & 0xFFFF) << 16 | position & 0xFFFF,
        tp & 0x7F | (generation & 0xF) << 8 | (data_index & 0x1F) << 16
        | (pilot_index & 0x1F) << 24,
    ] + list(sums)
    return Record(RECORD_CORRELATION, channel, words)


def symbol(channel, period, count, value):
    return Record(RECORD_SYMBOL, channel, [(period & 0xFFFF) << 16 | count & 0xFFFF, value])


def observables(channel, period, position, fields):
    words = [
        (period & 0xFFFF) << 16 | position & 0xFFFF,
        fields.chip & 0x3FFF | (fields.data_index & 0x1F) << 16
        | (fields.pilot_index & 0x1F) << 24,
        fields.fraction,
        fields.phase,
        fields.cycles,
        fields.symbols & 0xFFFF | (fields.generation & 0xF) << 16,
    ]
    return Record(RECORD_OBSERVABLES, channel, words)


def status(channel, state, generation, carrier_rate, code_rate, period=None, lock=False,
           missed_arm=False, loop_late=False, cn0=0):
    """A status record; period None leaves the period field unchecked."""
    first = (state & 7 | (generation & 0xF) << 4 | int(lock) << 8 | int(missed_arm) << 9
             | int(loop_late) << 10)
    first_mask = MASK32
    if period is None:
        first_mask = 0x0000_FFFF
    else:
        first |= (period & 0xFFFF) << 16
    masks = [first_mask, MASK32, MASK32, MASK32]
    return Record(RECORD_STATUS, channel, [first, carrier_rate, code_rate, cn0 & 0xFFFF],
                  masks)
