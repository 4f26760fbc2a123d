from .code import secondary_chip

ENERGY_MAX = (1 << 32) - 1
WINDOW_LIMIT = 32767


class Decision:
    __slots__ = ("accepted", "best", "second", "energies", "k", "negative")

    def __init__(self, accepted, best, second, energies, k, negative):
        self.accepted = accepted
        self.best = best
        self.second = second
        self.energies = energies
        self.k = k
        self.negative = negative

    def index_after_next_epoch(self, length):
        """Index of the period after the next epoch, sent to the lane."""
        return (self.best + self.k + 2) % length


class SecondarySearch:
    """Search over every secondary code phase of one component."""

    def __init__(self, code, length):
        self.code = code
        self.length = length
        self.tries = 0
        self.restart()

    def restart(self):
        self.k = 0
        self.sums = [0] * self.length
        self.energies = [0] * self.length
        self.closes = [0] * self.length
        self.last_window = [0] * self.length

    def period(self, prompt, windows, shift, threshold, margin):
        """Adds one period's prompt; returns a Decision when the component decides."""
        length = self.length
        k = self.k
        for j in range(length):
            index = (j + k) % length
            self.sums[j] += prompt * secondary_chip(self.code, index)
            if index != length - 1:
                continue
            total = self.sums[j]
            self.sums[j] = 0
            self.closes[j] += 1
            if self.closes[j] == 1:
                continue
            self.last_window[j] = total
            clamped = max(-WINDOW_LIMIT - 1, min(WINDOW_LIMIT, total >> shift))
            self.energies[j] = min(ENERGY_MAX, self.energies[j] + clamped * clamped)

        self.k = k + 1
        if self.k < (windows + 1) * length:
            return None

        energies = list(self.energies)
        best = max(range(length), key=lambda j: (energies[j], -j))
        others = [energies[j] for j in range(length) if j != best]
        second = max(others) if others else 0
        accepted = energies[best] >= threshold and 16 * energies[best] >= margin * second
        decision = Decision(accepted, best, second, energies, k, self.last_window[best] < 0)
        if not accepted:
            self.tries += 1
            self.restart()
        return decision
