from collections import deque

from .regs import (FIFO_DEPTH, IRQ_FIFO_LEVEL, IRQ_FIFO_OVERFLOW, IRQ_MASK, MASK32)


def saturating_increment(value):
    return min(value + 1, MASK32)


class HostPort:

    def __init__(self):
        self.fifo = deque()
        self.sequence = 0
        self.record_drops = 0
        self.irq_status = 0
        self.irq_enable = 0
        self.threshold = 512

    def set_irq(self, bit):
        self.irq_status |= 1 << bit

    def update_level(self):
        if len(self.fifo) >= self.threshold:
            self.set_irq(IRQ_FIFO_LEVEL)

    def push(self, record):
        """Writes a record whole or drops it whole; returns True if written."""
        if record.length + 1 > FIFO_DEPTH - len(self.fifo):
            self.record_drops = saturating_increment(self.record_drops)
            self.set_irq(IRQ_FIFO_OVERFLOW)
            self.update_level()
            return False
        self.fifo.append(record.header(self.sequence))
        self.fifo.extend(record.words)
        self.sequence = (self.sequence + 1) & 0xFFFF
        self.update_level()
        return True

    def pop(self):
        """Returns (word, error)."""
        if not self.fifo:
            return 0, True
        word = self.fifo.popleft()
        self.update_level()
        return word, False

    def clear_irq(self, value):
        self.irq_status &= ~value & IRQ_MASK
        self.update_level()

    @property
    def irq(self):
        return bool(self.irq_status & self.irq_enable)
