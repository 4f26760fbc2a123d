import numpy as np

from dgnmodel.code import NH10, NH20, secondary_values
from dgnmodel.sync import SecondarySearch

NH20_CHIPS = secondary_values(*NH20)
NH10_CHIPS = secondary_values(*NH10)


def windows_energy(sums, shift):
    clamped = np.clip(np.asarray(sums) >> shift, -32768, 32767)
    return int(np.sum(clamped * clamped))


def run_search(search, prompts, windows, shift, threshold, margin):
    decisions = []
    for k, prompt in enumerate(prompts):
        decision = search.period(int(prompt), windows, shift, threshold, margin)
        if decision is not None:
            decisions.append((k, decision))
    return decisions


def nh20_prompts(periods, truth, amplitude, lobe_phase, lobe_amplitude):
    """Pilot prompt of a true phase plus a weaker copy at another phase."""
    k = np.arange(periods)
    return (amplitude * NH20_CHIPS[(truth + k) % 20]
            + lobe_amplitude * NH20_CHIPS[(lobe_phase + k) % 20])


def expected_nh20_energy(j, truth, amplitude, lobe_phase, lobe_amplitude, windows, shift):
    # each window of hypothesis j covers one whole code cycle, the same every time
    window = int(sum(int(NH20_CHIPS[(j + n) % 20])
                     * (amplitude * int(NH20_CHIPS[(truth + n) % 20])
                        + lobe_amplitude * int(NH20_CHIPS[(lobe_phase + n) % 20]))
                     for n in range(20)))
    return windows_energy([window] * windows, shift)


def test_nh20_lobe_does_not_win_at_threshold():
    truth, lobe, windows, shift = 13, 4, 3, 4
    amplitude, lobe_amplitude = 900, 800
    prompts = nh20_prompts((windows + 1) * 20, truth, amplitude, lobe, lobe_amplitude)
    energies = [expected_nh20_energy(j, truth, amplitude, lobe, lobe_amplitude, windows, shift)
                for j in range(20)]
    best = energies[truth]
    second = max(e for j, e in enumerate(energies) if j != truth)
    assert second == energies[lobe] and second < best < 2 * second

    # exactly at the threshold and at the margin: accepted
    margin = 16 * best // second
    search = SecondarySearch(*NH20)
    (k, decision), = run_search(search, prompts, windows, shift, best, margin)
    assert k == (windows + 1) * 20 - 1
    assert decision.accepted and decision.best == truth
    assert decision.energies == energies
    assert decision.second == second
    assert not decision.negative
    # period k has index truth + k, so the one after the next epoch has truth + k + 2
    assert decision.index_after_next_epoch(20) == (truth + k + 2) % 20

    # one above the threshold, or one more in the margin, is a failed try
    for threshold, wider in ((best + 1, margin), (best, margin + 1)):
        search = SecondarySearch(*NH20)
        (k, decision), = run_search(search, prompts, windows, shift, threshold, wider)
        assert not decision.accepted and decision.best == truth
        assert search.tries == 1 and search.k == 0
        assert search.energies == [0] * 20


def test_nh20_first_close_only_clears():
    # period 0 lies in the first, partial window of every hypothesis
    truth = 7
    clean = list(500 * NH20_CHIPS[(truth + np.arange(60)) % 20])
    spoiled = [-(1 << 21)] + clean[1:]
    results = []
    for prompts in (clean, spoiled):
        search = SecondarySearch(*NH20)
        (k, decision), = run_search(search, prompts, 2, 0, 0, 0)
        results.append(decision.energies)
        assert decision.accepted and decision.best == truth
        assert decision.energies[truth] == 2 * (20 * 500) ** 2
    assert results[0] == results[1]


def test_nh20_inverted_and_clamped():
    truth = 19
    prompts = -3000 * NH20_CHIPS[(truth + np.arange(40)) % 20]
    search = SecondarySearch(*NH20)
    (k, decision), = run_search(search, prompts, 1, 0, 0, 0)
    assert decision.best == truth and decision.negative
    assert decision.energies[truth] == 32768 ** 2
    assert decision.index_after_next_epoch(20) == (truth + 39 + 2) % 20


def test_equal_energies_take_the_lowest_phase():
    search = SecondarySearch(*NH20)
    (k, decision), = run_search(search, [0] * 40, 1, 0, 0, 0)
    assert decision.accepted and decision.best == 0 and decision.second == 0


def test_energy_clamps_at_32_bits():
    search = SecondarySearch(*NH20)
    prompts = 2000 * NH20_CHIPS[(5 + np.arange(21 * 20)) % 20]
    decisions = run_search(search, prompts, 20, 0, 0, 0)
    assert decisions[0][1].energies[5] == (1 << 32) - 1


def test_nh10_with_symbol_changes_in_most_windows():
    rng = np.random.default_rng(3)
    truth, windows = 6, 8
    periods = (windows + 1) * 10
    # symbols change at every data index 0 of the true phase
    symbol_count = periods // 10 + 2
    symbols = np.ones(symbol_count, dtype=np.int64)
    while np.sum(symbols[1:] != symbols[:-1]) < symbol_count * 2 // 3:
        symbols = rng.choice([-1, 1], symbol_count)
    k = np.arange(periods)
    index = (truth + k) % 10
    symbol = symbols[(truth + k) // 10]
    noise = rng.integers(-40, 41, periods)
    prompts = 700 * symbol * NH10_CHIPS[index] + noise

    search = SecondarySearch(*NH10)
    (k_decided, decision), = run_search(search, prompts, windows, 2, 0, 24)
    assert decision.accepted and decision.best == truth
    assert decision.index_after_next_epoch(10) == (truth + k_decided + 2) % 10

    # the winner's windows are whole symbols: recompute its energy by hand
    sums = []
    for start in range(10 - truth, periods - 9, 10):
        if start + 10 > periods:
            break
        sums.append(int(np.sum(prompts[start:start + 10] * NH10_CHIPS[(truth + np.arange(
            start, start + 10)) % 10])))
    assert len(sums) == windows
    assert decision.energies[truth] == windows_energy(sums, 2)
    assert 16 * decision.energies[truth] >= 24 * decision.second


def test_nh10_without_margin_fails_on_noise():
    rng = np.random.default_rng(8)
    prompts = rng.integers(-300, 301, 40)
    search = SecondarySearch(*NH10)
    decisions = run_search(search, prompts, 3, 0, 0, 64)
    assert len(decisions) == 1 and not decisions[0][1].accepted
    assert search.tries == 1
