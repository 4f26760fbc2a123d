from common import IRQ_STATUS, MASK32, Case
from dgnmodel import Dgn, engine

LENGTH = 64
SAMPLES = 4 * LENGTH
SEARCH_BITS = 1 << 2 | 1 << 12 | 1 << 13
HOST = 31
PEAKS = 5
JOBS = 16
# R of 6 is the most that fits a 64-chip period
MOST_REPLAYS = 6

case = Case(seed=5)
case.model = Dgn(engine=True)
rng = case.rng
case.idle(30)
case.setup_codes(length=LENGTH, short_cycle=60)


def random_job(period):
    """A job with every staged field drawn over its range, within the job checks and about
    fifty periods. The reference lies up to 2^31 - 2^20 periods behind the first capture,
    so the request arithmetic runs on large period counts."""
    pilot = rng.random() < 0.5
    replays = rng.randint(1, MOST_REPLAYS)
    bins = rng.randint(1, 3)
    blocks = rng.randint(1, 3)
    groups = -(-bins * blocks // replays)
    coherent = rng.randint(1, 4) if pilot else 1
    terms = rng.randint(1, max(1, 12 // (groups * coherent)))
    scale = rng.choice((0, 0, 1, 2, rng.randrange(8, 16)))
    threshold = rng.choice((0, rng.getrandbits(12), rng.getrandbits(16)))
    if scale >= 8:
        # a large shift leaves the energies a few units apart, so equal ones within a
        # replay are kept out of the list
        threshold |= 0x1000
    behind = rng.choice((0, rng.randrange(1 << 11), rng.randrange((1 << 31) - (1 << 20))))
    return dict(first_bin=rng.randint(-0x8000, 0x7FFF), bin_count=bins,
                bin_step=rng.getrandbits(16), first_block=rng.randrange(1021),
                block_count=blocks, replays=replays, terms=terms, coherent=coherent,
                threshold=threshold,
                mode=int(pilot), stop=rng.random() < 0.3, nh_phase=rng.randrange(20),
                scale=scale,
                reference=(period + 1 - behind) & MASK32,
                data_states=(rng.getrandbits(13), rng.getrandbits(13)),
                pilot_states=(rng.getrandbits(13), rng.getrandbits(13)))


# one job runs while fifteen wait, each from a different staging of every field
case.noise(SAMPLES + SAMPLES // 2, sigma=3.0)
period = case.signal_time // SAMPLES
jobs = [random_job(period) for _ in range(JOBS)]
for job in jobs:
    for address, data in engine.job_writes(**job):
        case.write(address, data, expect_error=False)
    case.write(engine.JOB_PUSH, 0, expect_error=False)
case.read(engine.JOB_STATUS)
for address in (engine.JOB_BINS, engine.JOB_BIN_STEP, engine.JOB_BLOCKS, engine.JOB_COUNTS,
                engine.JOB_THRESHOLD, engine.JOB_CONTROL, engine.JOB_DATA_STATES,
                engine.JOB_PILOT_STATES, engine.JOB_REFERENCE):
    case.read(address)

# the queue drains in order
for _ in range(40):
    case.noise(20 * SAMPLES, sigma=3.0)
    case.read(IRQ_STATUS, mask=SEARCH_BITS & ~(1 << 2))
    if len(case.expected_records(PEAKS, HOST)) == JOBS:
        break
case.noise(4 * SAMPLES, sigma=3.0)
case.read(engine.JOB_STATUS)
case.read(IRQ_STATUS, mask=SEARCH_BITS)

records = case.expected_records(PEAKS, HOST)
assert [record[2][0] & 0xF for record in records] == list(range(JOBS))
assert sum(1 for record in records if record[2][0] & 0x10) >= JOBS // 2
assert case.model.engine.ties == 0
case.finish()
