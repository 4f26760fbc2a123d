"""Filter coefficients for a loop noise bandwidth, set on the discrete loop.

A loop updated every T seconds is far from its continuous design when Bn T
is 0.2, so the gain is scaled until the noise bandwidth of the discrete loop
itself, sum(h^2) / (2 T) over its impulse response h from discriminator
noise to the interval's mean error, equals the target.  The response
includes the block's timing, in which a new rate starts one code period
after the interval that produced it.
"""

import math

SAMPLE_RATE = 40.92e6
DAMPING = 1.0 / math.sqrt(2.0)


def impulse_response(periods, period_seconds, update, steps=1000):
    """Mean error per interval after a unit discriminator impulse at job 0.

    update(d) takes a discriminator value and returns the new rate (error
    units per second); it keeps its own integrator state.
    """
    phase = 0.0
    rate = 0.0
    pending = 0.0
    response = []
    for job in range(steps):
        total = 0.0
        for _ in range(periods):
            total += phase + rate * period_seconds / 2
            phase += rate * period_seconds
            rate = pending
        error = -total / periods
        response.append(error)
        pending = update(error + (1.0 if job == 0 else 0.0))
    return response


def noise_bandwidth(periods, period_seconds, update):
    interval = periods * period_seconds
    response = impulse_response(periods, period_seconds, update)
    return sum(h * h for h in response) / (2 * interval)


def second_order(natural, interval):
    kp = 2 * DAMPING * natural
    ki = natural * natural
    state = {"w": 0.0}

    def update(d):
        state["w"] += ki * interval * d
        return state["w"] + kp * d
    return update, kp, ki


def first_order(gain):
    return lambda d: gain * d


def _solve(target, measure, low, high):
    for _ in range(60):
        middle = math.sqrt(low * high)
        if measure(middle) < target:
            low = middle
        else:
            high = middle
    return math.sqrt(low * high)


def carrier_gains(bandwidth, periods, period_seconds):
    """(kp, ki) in 1/s and 1/s^2 of a second-order loop with damping 0.707."""
    interval = periods * period_seconds

    def measure(natural):
        return noise_bandwidth(periods, period_seconds, second_order(natural, interval)[0])
    natural = _solve(bandwidth, measure, bandwidth * 0.1, bandwidth * 10)
    _, kp, ki = second_order(natural, interval)
    return kp, ki


def code_gain(bandwidth, periods, period_seconds):
    """Gain in 1/s of a first-order loop."""
    def measure(gain):
        return noise_bandwidth(periods, period_seconds, first_order(gain))
    return _solve(bandwidth, measure, bandwidth * 0.5, bandwidth * 20)


def carrier_coefficients(kp, ki, interval):
    """c0 and c1 for an error in 2^-24 cycles and a rate in 2^-32 cycles per sample."""
    scale = float(1 << 40) / SAMPLE_RATE
    return int(round(kp * scale)), int(round(ki * interval * scale))


def code_coefficient(gain):
    """k0 for a discriminator close to 2t 2^16 and a rate in 2^-32 chips per sample."""
    return int(round(gain * float(1 << 47) / SAMPLE_RATE))


def fll_coefficient(fraction, half_seconds):
    """f0 that removes a fraction of the frequency error per job."""
    return int(round(fraction / half_seconds * float(1 << 40) / SAMPLE_RATE))
