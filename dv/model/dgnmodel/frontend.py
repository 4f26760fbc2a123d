import numpy as np

from .regs import HIST_BINS, MASK32

LOOK_AHEAD = 4


class FrontEnd:

    def __init__(self):
        self.threshold = 0
        self.hold = 0
        self.blank_count = 0
        self.window = 0
        self.hist_i = [0] * HIST_BINS
        self.hist_q = [0] * HIST_BINS
        self.restart_window()

        # look-ahead delay line and blanker hold
        self.held_i = np.zeros(0, dtype=np.int64)
        self.held_q = np.zeros(0, dtype=np.int64)
        self.held_tic = np.zeros(0, dtype=bool)
        self.last_trigger = None
        self.entered = 0

    def restart_window(self):
        self.count_i = np.zeros(HIST_BINS, dtype=np.int64)
        self.count_q = np.zeros(HIST_BINS, dtype=np.int64)
        self.window_fill = 0

    def set_blank_config(self, value):
        self.threshold = value & 0xF
        self.hold = (value >> 8) & 0xFFFF

    def set_window(self, value):
        self.window = value
        self.restart_window()

    def push(self, i, q, tic):
        """Takes arriving samples and returns the samples pushed out, blanked."""
        all_i = np.concatenate([self.held_i, np.asarray(i, dtype=np.int64)])
        all_q = np.concatenate([self.held_q, np.asarray(q, dtype=np.int64)])
        all_tic = np.concatenate([self.held_tic, np.asarray(tic, dtype=bool)])
        base = self.entered - len(self.held_i)
        self.entered += len(i)
        out = max(0, len(all_i) - LOOK_AHEAD)

        out_i = all_i[:out].copy()
        out_q = all_q[:out].copy()
        if self.threshold and out:
            magnitude = np.maximum(np.abs(all_i), np.abs(all_q))
            trigger = magnitude >= self.threshold
            index = np.arange(len(all_i), dtype=np.int64)
            never = -(1 << 40)
            last = np.maximum.accumulate(np.where(trigger, index, never))
            if self.last_trigger is not None:
                last = np.maximum(last, self.last_trigger - base)
            covered = (index - last) <= self.hold
            running = np.concatenate([[0], np.cumsum(trigger)])
            ahead = running[LOOK_AHEAD + 1:LOOK_AHEAD + 1 + out] - running[1:1 + out] > 0
            blanked = covered[:out] | ahead
            out_i[blanked] = 0
            out_q[blanked] = 0
            self.blank_count = min(MASK32, self.blank_count + int(blanked.sum()))
            hits = np.nonzero(trigger[:out])[0]
            if len(hits):
                self.last_trigger = base + int(hits[-1])
        elif out:
            self.last_trigger = None

        out_tic = all_tic[:out]
        self.held_i = all_i[out:]
        self.held_q = all_q[out:]
        self.held_tic = all_tic[out:]
        self._histogram(out_i, out_q)
        return out_i, out_q, out_tic

    def _histogram(self, out_i, out_q):
        if not self.window:
            return
        abs_i = np.abs(out_i)
        abs_q = np.abs(out_q)
        k = 0
        while k < len(abs_i):
            take = min(self.window - self.window_fill, len(abs_i) - k)
            self.count_i += np.bincount(abs_i[k:k + take], minlength=HIST_BINS)
            self.count_q += np.bincount(abs_q[k:k + take], minlength=HIST_BINS)
            self.window_fill += take
            k += take
            if self.window_fill == self.window:
                self.hist_i = [min(int(c), MASK32) for c in self.count_i]
                self.hist_q = [min(int(c), MASK32) for c in self.count_q]
                self.restart_window()
