"""The model's register, tag and timing rules on small scripts worked by hand from the interface."""
import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import cd_arith as ca  # noqa: E402
import cd_model as cm  # noqa: E402

MASK = 0xFFFF_FFFF


def zero_beat(model):
    return np.zeros(model.samples), np.zeros(model.samples)


def random_beat(model, rng):
    return tuple(rng.integers(-128, 128, model.samples) + 1j * rng.integers(-128, 128, model.samples) for _ in "xy")


def status(model):
    return model.read(cm.ADDR_STATUS)[0]


def at_cycle(model, cycle):
    """Idle lines so that the next access completes in the given cycle."""
    model.idle(cycle - model.cycle - 2)


@pytest.mark.parametrize("build", ["full", "layout"])
def test_reset_values(build):
    model = cm.Compensator(build)
    expected = {cm.ADDR_ID: 0x4344_4310, cm.ADDR_COMMAND: 0, cm.ADDR_CHIRP: 0, cm.ADDR_EDGE: model.points // 2,
                cm.ADDR_POWER_WINDOW: 10, cm.ADDR_COEF_INDEX: 0, cm.ADDR_STATUS: 0, cm.ADDR_BEAT_COUNT: 0,
                cm.ADDR_SAT_COUNT: 0, cm.ADDR_POWER_X: 0, cm.ADDR_POWER_Y: 0, cm.ADDR_POWER_COUNT: 0}
    for addr, value in expected.items():
        assert model.read(addr) == (value, 0, MASK)
    # bin 1 of the delay bank is exp(-j 2 pi / 8), 724 - 724j
    model.write(cm.ADDR_COEF_INDEX, 1)
    assert model.read(cm.ADDR_COEF_DATA)[0] == ((-724 & 0xFFFF) << 16) | 724


def test_strobes_and_reserved_bits():
    model = cm.Compensator("full")
    model.write(cm.ADDR_CHIRP, 0x1122_3344)
    model.write(cm.ADDR_CHIRP, 0xAABB_CCDD, 0x2)
    assert model.read(cm.ADDR_CHIRP)[0] == 0x1122_CC44
    model.write(cm.ADDR_EDGE, 0xFFFF_FFFF)
    assert model.read(cm.ADDR_EDGE)[0] == 0xFF
    model.write(cm.ADDR_POWER_WINDOW, 0xFFFF_FFF3, 0xE)
    assert model.read(cm.ADDR_POWER_WINDOW)[0] == 10
    model.write(cm.ADDR_COEF_INDEX, 0xFFFF_FFFF, 0x4)
    assert model.read(cm.ADDR_COEF_INDEX)[0] == 0x1_0000
    # an address's two low bits are ignored
    assert model.read(cm.ADDR_CHIRP + 3)[0] == 0x1122_CC44


def test_refused_accesses():
    model = cm.Compensator("full")
    for addr in (0x014, 0x028, 0x03C, 0x04C, 0xFFC):
        assert model.read(addr) == (0, 1, MASK)
        assert model.write(addr, 0) == 1
    for addr in cm.READ_ONLY:
        assert model.write(addr, 0, 0) == 1
    assert model.write(cm.ADDR_COMMAND, cm.APPLY | cm.GENERATE) == 1
    assert model.write(cm.ADDR_COMMAND, cm.APPLY | cm.GENERATE, 0xE) == 0
    model.write(cm.ADDR_COEF_INDEX, 128)
    assert model.read(cm.ADDR_COEF_DATA) == (0, 1, MASK)
    assert model.write(cm.ADDR_COEF_DATA, 0) == 1
    model.write(cm.ADDR_COEF_INDEX, 0x1_0003)
    assert model.write(cm.ADDR_COEF_DATA, 0) == 1
    assert model.read(cm.ADDR_COEF_DATA)[1] == 0
    model.write(cm.ADDR_COEF_INDEX, 3)
    assert model.write(cm.ADDR_COEF_DATA, 0, 0x7) == 1
    assert model.write(cm.ADDR_COEF_DATA, 1025) == 1
    assert model.write(cm.ADDR_COEF_DATA, 0xFC00_0400) == 0  # -1024 and 1024 are in range
    assert model.write(cm.ADDR_COEF_DATA, 0x0000_8000) == 1
    assert model.read(cm.ADDR_COEF_INDEX)[0] == 4


def test_index_steps_and_wraps():
    model = cm.Compensator("layout")
    model.write(cm.ADDR_COEF_INDEX, 30)
    model.write(cm.ADDR_COEF_DATA, 0x0001_0002)
    model.read(cm.ADDR_COEF_DATA)
    assert model.read(cm.ADDR_COEF_INDEX)[0] == 0
    model.write(cm.ADDR_COEF_INDEX, 30)
    assert model.read(cm.ADDR_COEF_DATA)[0] == 0x0001_0002


@pytest.mark.parametrize("build", ["full", "layout"])
def test_pending_span_and_load(build):
    """APPLY completing in cycle t: PENDING from t + 1 through the load at the end of t + 7 (t + 5 in the
    layout build), refusals up to the load cycle, the old bank read in it, the new one after."""
    model = cm.Compensator(build)
    last = model.load_delay - 1
    model.write(cm.ADDR_COEF_INDEX, 0)
    model.write(cm.ADDR_COEF_DATA, 0x0000_0100)
    model.write(cm.ADDR_COEF_INDEX, 0x1_0000)
    model.write(cm.ADDR_COMMAND, cm.APPLY)
    t = model.cycle
    at_cycle(model, t + 1)
    assert status(model) & cm.STATUS_PENDING
    at_cycle(model, t + last)
    assert model.write(cm.ADDR_COMMAND, cm.GENERATE) == 1
    model.cycle -= 2
    assert model.read(cm.ADDR_COEF_DATA)[0] == 1024
    assert model.cycle == t + last
    assert status(model) == 0
    model.write(cm.ADDR_COEF_INDEX, 0x1_0000)
    assert model.read(cm.ADDR_COEF_DATA)[0] == 0x100


def test_pending_every_two_cycles():
    model = cm.Compensator("full")
    model.write(cm.ADDR_COMMAND, cm.APPLY)
    assert [status(model) >> 1 for _ in range(5)] == [1, 1, 1, 0, 0]
    model.write(cm.ADDR_COMMAND, cm.APPLY)
    model.idle(1)
    assert [status(model) >> 1 for _ in range(5)] == [1, 1, 1, 0, 0]
    model.write(cm.ADDR_COMMAND, cm.APPLY)
    model.idle(4)
    assert [status(model) >> 1 for _ in range(2)] == [1, 0]  # t + 7 and t + 9


def test_busy_span():
    model = cm.Compensator("full")
    model.write(cm.ADDR_COMMAND, cm.GENERATE)
    g = model.cycle
    model.idle(1)
    assert status(model) == 1  # g + 3
    at_cycle(model, g + 132)
    assert model.write(cm.ADDR_COMMAND, cm.APPLY) == 1
    assert status(model) == 0  # g + 134
    model.write(cm.ADDR_COMMAND, cm.GENERATE)
    g = model.cycle
    at_cycle(model, g + 133)
    assert model.write(cm.ADDR_COMMAND, cm.APPLY) == 0


def test_chirp_written_while_busy_reaches_next_generate():
    model = cm.Compensator("full")
    model.write(cm.ADDR_COMMAND, cm.GENERATE)
    assert model.write(cm.ADDR_CHIRP, 1234567) == 0
    assert model.write(cm.ADDR_EDGE, 30) == 0
    model.idle(140)
    model.write(cm.ADDR_COMMAND, cm.GENERATE)
    model.idle(140)
    re, im = ca.generate(1234567, 30, 128, 32)
    assert np.array_equal(model.shadow[0], re) and np.array_equal(model.shadow[1], im)


def test_apply_tags_by_placement():
    model = cm.Compensator("full")
    rng = np.random.default_rng(1)
    first = model.beat(*random_beat(model, rng))
    model.write(cm.ADDR_COEF_INDEX, 0)
    model.write(cm.ADDR_COEF_DATA, 0x0000_0200)
    model.write(cm.ADDR_COMMAND, cm.APPLY)
    second = model.beat(*random_beat(model, rng))
    assert model.bank_of(first)[0][0] == 1024
    assert model.bank_of(second)[0][0] == 512
    assert model.bank_of(second)[0][1] == 724


def test_beat_count_started_and_delay():
    model = cm.Compensator("layout")
    rng = np.random.default_rng(2)
    beats = [random_beat(model, rng) for _ in range(4)]
    for beat in beats:
        model.beat(*beat)
    assert model.read(cm.ADDR_BEAT_COUNT)[0] == 4
    assert status(model) == cm.STATUS_STARTED
    x = np.concatenate([b[0] for b in beats])
    out = np.concatenate([model.output(i)[0] for i in range(4)])
    delayed = np.concatenate([np.zeros(4), x[:-4]])
    assert np.abs(out - delayed).max() <= np.sqrt(2)


def test_sat_count_and_clear_in_the_adding_cycle():
    """A beat accepted in cycle t is counted at the end of t + 16. CLEAR in t + 16 keeps its count, CLEAR in
    t + 17 removes it."""
    for offset, kept in ((15, True), (16, True), (17, False)):
        model = cm.Compensator("full")
        model.write(cm.ADDR_COEF_INDEX, 0)
        for _ in range(model.points):
            model.write(cm.ADDR_COEF_DATA, 0x0400_0400)
        model.write(cm.ADDR_COMMAND, cm.APPLY)
        model.idle(10)
        full = np.full(model.samples, 127 + 127j)
        index = model.beat(full, full)
        t = model.cycle
        saturated = model.output(index)[2]
        assert saturated > 0
        at_cycle(model, t + offset)
        model.write(cm.ADDR_COMMAND, cm.CLEAR)
        assert model.read(cm.ADDR_SAT_COUNT)[0] == (saturated if kept else 0)


def test_sat_count_read_cycles():
    model = cm.Compensator("full")
    model.write(cm.ADDR_COEF_INDEX, 0)
    for _ in range(model.points):
        model.write(cm.ADDR_COEF_DATA, 0x0400_0400)
    model.write(cm.ADDR_COMMAND, cm.APPLY)
    model.idle(10)
    full = np.full(model.samples, 127 + 127j)
    index = model.beat(full, full)
    t = model.cycle
    at_cycle(model, t + 16)
    assert model.read(cm.ADDR_SAT_COUNT)[0] == 0
    model.cycle -= 1
    assert model.read(cm.ADDR_SAT_COUNT)[0] == model.output(index)[2]


def test_power_windows():
    model = cm.Compensator("full")
    model.write(cm.ADDR_POWER_WINDOW, 1)
    x = np.full(model.samples, 3 + 4j)
    y = np.full(model.samples, 1 + 0j)
    model.beat(x, y)
    model.write(cm.ADDR_POWER_WINDOW, 0)  # inside window 0, so it takes effect at window 1
    model.beat(x, y)
    t = model.cycle
    assert model.read(cm.ADDR_POWER_COUNT)[0] == 0  # t + 2
    model.cycle -= 1
    assert model.read(cm.ADDR_POWER_COUNT)[0] == 1  # t + 3
    assert model.read(cm.ADDR_POWER_X)[0] == 2 * 25 * model.samples
    assert model.read(cm.ADDR_POWER_Y)[0] == 2 * model.samples
    model.beat(x, y)
    model.idle(1)
    assert model.read(cm.ADDR_POWER_COUNT)[0] == 2
    assert model.read(cm.ADDR_POWER_X)[0] == 25 * model.samples
    assert t < model.cycle


def test_power_log_above_ten():
    model = cm.Compensator("layout")
    model.write(cm.ADDR_POWER_WINDOW, 15)
    for _ in range(1024):
        model.beat(*zero_beat(model))
    model.idle(2)
    assert model.read(cm.ADDR_POWER_COUNT)[0] == 1


def test_reset_cuts_beats_in_flight():
    model = cm.Compensator("full")
    for _ in range(20):
        model.beat(*zero_beat(model))
    # beat k accepted in cycle k (from 0), delivered in k + 17, the reset starts in cycle 20
    delivered = model.reset_line(3)
    assert delivered == [0, 1, 2]
    assert status(model) == 0
    assert model.read(cm.ADDR_BEAT_COUNT)[0] == 0


def test_reset_clears_history_bank_and_generation():
    model = cm.Compensator("full")
    model.write(cm.ADDR_CHIRP, 5378022)
    model.write(cm.ADDR_COMMAND, cm.GENERATE)
    model.beat(np.full(model.samples, 100 + 0j), np.zeros(model.samples))
    model.reset_line(4)
    assert model.read(cm.ADDR_STATUS)[0] == 0
    assert model.read(cm.ADDR_CHIRP)[0] == 0
    index = model.beat(*zero_beat(model))
    assert not np.any(model.blocks[index][0])
    assert np.array_equal(model.bank_of(index), np.stack(ca.delay_bank(128)))


def test_uncertain_under_backpressure():
    """With a sink that can stall, PENDING is certain right after the APPLY and after eight accepted beats,
    BUSY is certain once the shortest timeline has passed N + 5 cycles, and the rest is masked or refused."""
    model = cm.Compensator("full")
    model.set_timing(sink_always=False)
    model.write(cm.ADDR_COMMAND, cm.APPLY)
    assert model.read(cm.ADDR_STATUS) == (cm.STATUS_PENDING, 0, MASK)
    model.idle(10)
    assert model.read(cm.ADDR_STATUS)[2] == MASK & ~cm.STATUS_PENDING
    with pytest.raises(cm.Uncertain):
        model.write(cm.ADDR_COMMAND, cm.APPLY)
    for _ in range(7):
        model.beat(*zero_beat(model))
    assert model.read(cm.ADDR_STATUS)[2] == MASK & ~cm.STATUS_PENDING
    model.beat(*zero_beat(model))
    assert model.read(cm.ADDR_STATUS) == (cm.STATUS_STARTED, 0, MASK)
    model.write(cm.ADDR_COMMAND, cm.GENERATE)
    model.beat(*zero_beat(model))
    assert model.read(cm.ADDR_STATUS)[2] == MASK & ~cm.STATUS_BUSY
    for _ in range(131):
        model.beat(*zero_beat(model))
    assert model.read(cm.ADDR_STATUS) == (cm.STATUS_STARTED, 0, MASK)


def test_during_traffic_placement():
    """During traffic an access placed before beat m may complete anywhere after beat m - 1, so BEAT_COUNT is
    exact, PENDING is masked until eight beats have passed, and a window's sums show three cycles on."""
    model = cm.Compensator("full")
    model.set_timing(traffic=True)
    model.write(cm.ADDR_POWER_WINDOW, 0)
    model.beat(*zero_beat(model))
    model.write(cm.ADDR_COMMAND, cm.APPLY)
    assert model.read(cm.ADDR_BEAT_COUNT) == (1, 0, MASK)
    assert model.read(cm.ADDR_STATUS)[2] == MASK & ~cm.STATUS_PENDING
    assert model.read(cm.ADDR_POWER_COUNT) == (1, 0, MASK)
    for _ in range(7):
        model.beat(*zero_beat(model))
    assert model.read(cm.ADDR_STATUS)[2] == MASK & ~cm.STATUS_PENDING
    model.beat(*zero_beat(model))
    assert model.read(cm.ADDR_POWER_COUNT)[2] == 0
    assert model.read(cm.ADDR_STATUS) == (cm.STATUS_STARTED, 0, MASK)
    assert model.read(cm.ADDR_POWER_COUNT) == (9, 0, MASK)
