from .lane import ModelError

# fe_clk edges from a rising tic_in to the first sample that can carry it
TIC_DELAY = 3
RESET_MIN_LINES = 8
CORE_RESET_UNSURE_LINES = 4


class Stream:
    """Feeds a Dgn from sample port lines, one line per fe_clk cycle.

    flushed is the number of lines before a front-end reset whose samples
    the crossing loses.  The count depends on the clock phases, so a case
    that lets samples run into a reset generates once for each count.
    """

    def __init__(self, dgn, flushed=0):
        self.dgn = dgn
        self.flushed = flushed
        self.line = 0
        self.tic_level = False
        self.tic_low = 2
        self.tic_rises = []
        self.reset_lines = set()
        self.reset_run = 0
        self.unsure_until = 0
        self.dropped_until = 0
        self.crossing = []

    def feed(self, valid, i=0, q=0, tic=False, fe_reset=False):
        """One line: s_sample_valid, the sample, the tic_in level and fe_rst_n low."""
        line = self.line
        self.line += 1
        self._tic_pulse(bool(tic), line)
        self._pass_crossing(line)

        if fe_reset:
            if not self.reset_run:
                self.crossing = []
                self.dgn.fe_reset()
            self.reset_run += 1
            self.reset_lines.add(line)
            return
        if self.reset_run and self.reset_run < RESET_MIN_LINES:
            raise ModelError("front-end reset held for %d lines, fewer than %d"
                             % (self.reset_run, RESET_MIN_LINES))
        self.reset_run = 0

        if not valid:
            return
        if line < self.dropped_until:
            self._take_tic(line)
            return
        if line < self.unsure_until:
            raise ModelError("a sample on line %d may be dropped after a core reset" % line)
        self.crossing.append((line, int(i), int(q), self._take_tic(line)))

    def lines(self, text):
        """Lines of stream.hex: control digit, then I and Q as hex digits."""
        for entry in text.split():
            control = int(entry[0], 16)
            i = int(entry[1], 16)
            q = int(entry[2], 16)
            self.feed(control & 1, i - 16 if i > 7 else i, q - 16 if q > 7 else q,
                      bool(control & 2), bool(control & 4))

    def core_reset(self, lines=0):
        """Core reset ending after `lines` lines; the four lines after it are unsure.

        Samples still in the crossing are lost with the core's side of it.
        """
        self._pass_crossing(self.line)
        self.crossing = []
        self.dgn.core_reset()
        self.dropped_until = self.line + lines
        self.unsure_until = self.dropped_until + CORE_RESET_UNSURE_LINES

    def finish(self):
        """Hands every sample still in the crossing to the model."""
        self._pass_crossing(None)

    def _pass_crossing(self, line):
        while self.crossing and (line is None or self.crossing[0][0] < line - self.flushed):
            _, i, q, tic = self.crossing.pop(0)
            self.dgn.sample(i, q, tic)

    def _tic_pulse(self, level, line):
        if not level:
            self.tic_low += 1
        elif not self.tic_level:
            if self.tic_low < 2:
                raise ModelError("tic_in low for %d line before the rise on line %d"
                                 % (self.tic_low, line))
            self.tic_rises.append(line)
            self.tic_low = 0
        self.tic_level = level

    def _take_tic(self, line):
        """True when a TIC is due on a sample at this line; due TICs merge into one."""
        due = [rise for rise in self.tic_rises if rise + TIC_DELAY <= line]
        if not due:
            return False
        self.tic_rises = [rise for rise in self.tic_rises if rise + TIC_DELAY > line]
        taken = False
        for rise in due:
            met = any(edge in self.reset_lines for edge in range(rise - 1, rise + TIC_DELAY))
            if not met and any(rise < edge < line for edge in self.reset_lines):
                raise ModelError("the TIC of line %d waits across a front-end reset" % rise)
            taken = taken or not met
        return taken
