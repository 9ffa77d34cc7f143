# ----------------------------------------------------------------------------
# test_revision_cases.py: what the directed revision cases reach
# ----------------------------------------------------------------------------
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from dmd_model import fixed_det as fd  # noqa: E402
from dmd_model import make_case  # noqa: E402
from dmd_model import top  # noqa: E402

PED_MAX = (1 << 18) - 1
TOP_LEVEL = 63

CASES = make_case.load_cases()


def run_case(name):
    case = CASES.SCENARIOS[name](name)
    records = []
    for apb, chan, vec, prior in make_case.case_phases(case):
        records += top.run(apb, chan, vec, case.build, prior)[0]
    return case, records


def test_zf_4096qam_outer_levels_reaches_every_corner(monkeypatch):
    seen = []
    rule = fd.zf_penalties

    def collect(c, r, bits, a0, ped_shift):
        pen = rule(c, r, bits, a0, ped_shift)
        c, r, bits, a0, ped_shift = np.broadcast_arrays(c, r, bits, a0, ped_shift)
        flipped = pen[..., 0] + fd.increment(c, r, a0, ped_shift)
        seen.append((c.ravel(), r.ravel(), bits.ravel(), a0.ravel(), flipped.ravel()))
        return pen

    monkeypatch.setattr(fd, "zf_penalties", collect)
    _, records = run_case("zf_4096qam_outer_levels")
    assert all(record.status == top.OK for record in records)
    c, r, bits, a0, flipped = (np.concatenate(part) for part in zip(*seen))
    wide = bits == 6
    c, r, a0, flipped = c[wide], r[wide], a0[wide], flipped[wide]

    # c in each outer level's region, past it, and exactly zero
    for sign in (1, -1):
        outer = a0 == sign * TOP_LEVEL
        inside = outer & (np.abs(c) <= r * (TOP_LEVEL + 1))
        beyond = outer & (np.abs(c) > r * (TOP_LEVEL + 1))
        assert np.count_nonzero(inside) >= 20
        assert np.count_nonzero(beyond) >= 20
        # the sign-bit flip lane, both unsaturated and saturated
        assert np.any(inside & (flipped < PED_MAX))
        assert np.any(inside & (flipped == PED_MAX))
    assert np.count_nonzero(c == 0) >= 20
    assert np.any((c == 0) & (a0 == 1))
    assert np.any(np.abs(a0) == 1)


def test_latency_every_mode_covers_the_default_build():
    case, records = run_case("latency_every_mode")
    assert case.check_latency and case.build == top.DEFAULT
    assert all(record.status == top.OK for record in records)
    seen = {(r.mode.nss, r.mode.mods, r.mode.k, r.mode.m) for r in records}
    for nss in range(1, top.DEFAULT.nss_max + 1):
        modes = [mode for mode in seen if mode[0] == nss]
        assert {code for mode in modes for code in mode[1][:nss]} == set(range(6))
        assert any(mode[2] <= 8 for mode in modes) and any(mode[2] > 8 for mode in modes)
        assert {mode[3] for mode in modes} >= {0, 2 * nss}
    assert {1, 8, 9, 16} <= {mode[2] for mode in seen}


def test_arm_commit_race_files_keep_the_alignment(tmp_path):
    case = CASES.SCENARIOS["arm_commit_race"]("arm_commit_race")
    make_case.write_case(case, tmp_path)
    files = {name: (tmp_path / f"{name}.txt").read_text().splitlines() for name in ("apb", "chan", "vec")}
    assert not any(line.startswith("O ") for lines in files.values() for line in lines)
    arm = f"{top.CTX_BASE + top.R_ARM:03x}"
    for gen_, kind, gap in ((1, "E", "G 1"), (2, "W", "G 2"), (3, "W", "G 1")):
        # the ARM starts two cycles after the step that posts the barrier, and the beat follows
        # the wait and gap
        apb = files["apb"].index(f"B go{gen_}")
        assert files["apb"][apb + 1] == "D 2"
        assert files["apb"][apb + 2].startswith(f"{kind} {arm} ")
        chan = files["chan"].index(f"A go{gen_}")
        assert files["chan"][chan + 1] == gap
        assert files["chan"][chan + 2].split()[0] == f"{top.make_tuser(0, 0, gen_):04x}"
