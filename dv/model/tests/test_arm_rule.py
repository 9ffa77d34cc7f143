# ----------------------------------------------------------------------------
# test_arm_rule.py: ARM_GEN acceptance and the ARM at commits and failures
# ----------------------------------------------------------------------------
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from dmd_model import top  # noqa: E402

ARM = top.CTX_BASE + top.R_ARM
MODE = top.CTX_BASE + top.R_MODE
ACTIVE_MODE = top.CTX_BASE + top.R_ACTIVE_MODE
STORE = top.CTX_BASE + top.R_STORE
GOOD_MODE = 0x00200011
BAD_MODE = 0x00000011


def arm_word(gen):
    return 1 | gen << 4


def write(model, gen):
    """A context 0 write of one tone, committed at its first beat."""
    for beat in range(top.DEFAULT.nss_max):
        model.chan_beat(top.make_tuser(0, 0, gen), int(beat == top.DEFAULT.nss_max - 1), 1 << 12)


def new_model():
    model = top.Model()
    assert not model.apb_write(STORE, 1 << 16)
    return model


def committed(gen):
    model = new_model()
    write(model, gen)
    assert model.contexts[0].last_gen == gen
    return model


def test_any_arm_before_the_first_write():
    for gen in range(4):
        model = new_model()
        assert not model.apb_write(ARM, arm_word(gen))
        assert model.apb_read(ARM) == (arm_word(gen), False)


@pytest.mark.parametrize("last", range(4))
def test_arm_names_one_of_the_next_two_generations(last):
    for gen in range(4):
        model = committed(last)
        refused = model.apb_write(ARM, arm_word(gen))
        assert refused == (gen not in ((last + 1) % 4, (last + 2) % 4))
        assert model.apb_read(ARM)[0] == (0 if refused else arm_word(gen))
        # a clear is always taken, with ARM_GEN as written
        assert not model.apb_write(ARM, gen << 4)
        assert model.apb_read(ARM)[0] == gen << 4


def test_refused_arm_keeps_the_old_value():
    model = committed(1)
    assert not model.apb_write(ARM, arm_word(3))
    assert model.apb_write(ARM, arm_word(1))
    assert model.apb_read(ARM)[0] == arm_word(3)


def test_commit_of_the_armed_generation_copies():
    model = committed(0)
    assert not model.apb_write(MODE, GOOD_MODE)
    assert not model.apb_write(ARM, arm_word(1))
    write(model, 1)
    assert model.apb_read(ARM)[0] == 0
    assert model.apb_read(ACTIVE_MODE)[0] == GOOD_MODE


def test_commit_keeps_an_arm_for_the_next_generation():
    model = committed(0)
    assert not model.apb_write(MODE, GOOD_MODE)
    assert not model.apb_write(ARM, arm_word(2))
    write(model, 1)
    assert model.apb_read(ARM)[0] == arm_word(2)
    assert model.apb_read(ACTIVE_MODE)[0] == top.SHADOW_RESET[top.R_MODE]


def test_commit_past_the_armed_generation_clears():
    model = committed(0)
    assert not model.apb_write(ARM, arm_word(1))
    write(model, 2)
    assert model.apb_read(ARM)[0] == 0
    assert model.apb_read(ACTIVE_MODE)[0] == top.SHADOW_RESET[top.R_MODE]


def test_refused_mode_of_the_armed_generation_clears():
    model = committed(0)
    assert not model.apb_write(MODE, BAD_MODE)
    assert not model.apb_write(ARM, arm_word(1))
    write(model, 1)
    c = model.contexts[0]
    assert c.state == top.EMPTY and c.failed and c.last_gen == 1
    assert model.apb_read(ARM)[0] == 0
    assert model.apb_read(ACTIVE_MODE)[0] == top.SHADOW_RESET[top.R_MODE]


def test_failed_first_beat_sets_the_last_generation():
    model = new_model()
    model.chan_beat(top.make_tuser(0, 3, 2), 1, 0)
    assert model.contexts[0].last_gen == 2
    assert model.apb_write(ARM, arm_word(2))
    assert not model.apb_write(ARM, arm_word(3))


def test_arm_in_the_commit_cycle_meets_the_new_generation():
    # the commit is applied first, so an ARM for the committing generation
    # is late and an ARM for the one after it is taken and kept
    model = committed(0)
    write(model, 1)
    assert model.apb_write(ARM, arm_word(1))
    assert not model.apb_write(ARM, arm_word(2))
    assert model.apb_read(ARM)[0] == arm_word(2)


def test_hold_expiry_keeps_the_last_generation():
    model = committed(0)
    model.admit(top.make_tuser(0, 0, 1), 0, 0, top.HOLD)
    assert model.contexts[0].last_gen == 0
    assert not model.apb_write(ARM, arm_word(1))


def test_reset_forgets_the_last_generation():
    model = committed(0)
    model.reset()
    assert model.contexts[0].last_gen is None
    assert not model.apb_write(ARM, arm_word(0))
