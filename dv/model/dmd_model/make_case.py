# ----------------------------------------------------------------------------
# make_case.py: test case writer for the top-level testbench
# ----------------------------------------------------------------------------
"""Write the folder of a named test case.

Run from dv/model as ``python3 -m dmd_model.make_case --case NAME --out DIR``.
The scenarios are defined in dv/tests/cases/cases.py. ``--list`` prints
their names.
"""

import argparse
import importlib.util
import sys
from pathlib import Path

from . import top

CASES_FILE = Path(__file__).resolve().parents[2] / "tests" / "cases" / "cases.py"


def load_cases():
    """The scenario module of the repository."""
    spec = importlib.util.spec_from_file_location("dmd_cases", CASES_FILE)
    module = importlib.util.module_from_spec(spec)
    sys.modules["dmd_cases"] = module
    spec.loader.exec_module(module)
    return module


# ----------------------------------------------------------------------------
# File formats
# ----------------------------------------------------------------------------
def apb_line(op):
    kind = op[0]
    if kind in ("W", "E"):
        extra = "".join(f" {value:x}" for value in op[3:])
        return f"{kind} {op[1]:03x} {op[2] & top.MASK32:08x}{extra}"
    if kind in ("R", "P", "F"):
        return f"{kind} {op[1]:03x} {op[2] & op[3]:08x} {op[3]:08x}"
    if kind == "S":
        return f"R {op[1]:03x} {op[2] & op[3]:08x} {op[3]:08x}"
    if kind == "I":
        return f"I {op[1]:x}"
    if kind == "D":
        return f"D {op[1]}"
    if kind in ("A", "B"):
        return f"{kind} {op[1]}"
    if kind == "C":
        return f"C {op[1]} {op[2]}"
    raise ValueError(f"unknown APB operation {op!r}")


def stream_line(op, build, digits=None):
    """One line of a stream file. A beat may give the NRX of its write last."""
    kind = op[0]
    if kind == "T":
        digits = digits or 8 * build.nrx_max
        if op[3] >> (4 * digits):
            raise top.CaseError(f"beat {op[3]:x} is wider than {4 * digits} bits")
        lanes = op[4] if len(op) > 4 else None
        text = f"{op[1]:04x} {int(op[2])} {op[3]:0{digits}x}"
        return text if lanes is None else f"{text} {lanes}"
    if kind == "G":
        return f"G {op[1]}"
    if kind == "P" and op[1] == "credit":
        return "P credit"
    if kind == "P":
        return f"P {op[1]}" if op[1] == op[2] else f"P {op[1]} {op[2]}"
    if kind in ("A", "B"):
        return f"{kind} {op[1]}"
    raise ValueError(f"unknown stream operation {op!r}")


def prior_line(op, build):
    """One line of the prior stream file, its data in the width of the prior port."""
    return stream_line(op, build, digits=build.prior_data_w // 4)


def pairing_line(entry):
    """What a vector does at the head of the prior FIFO, then the late beats dropped after it.

    ``-`` PRIOR clear. With PRIOR set, ``T D`` consumes a matching beat, refused
    or not, ``K D`` refuses the head beat and leaves it there, ``M D`` consumes
    a refused or suspect beat that does not match and ``N D`` expires without
    a beat. D late beats leave the head after the vector and before the next
    vector with PRIOR set meets a beat, whether the list or the owed count made
    them late.
    """
    kind, drops = entry
    return kind if kind == "-" else f"{kind} {drops}"


def record_line(record, build):
    tuser, tlast, tdata = top.record_words(record, build)
    return f"{tuser:017x} {tlast} {tdata:0{build.rec_data_w // 4}x}"


def build_line(build):
    """The build a case needs, by name or by its five parameters."""
    params = (build.nss_max, build.k_max, build.tones, build.llr_w, build.nrx_max)
    if params == (4, 16, 2048, 8, 8):
        return "default"
    if params == (2, 4, 128, 8, 8):
        return "reduced"
    return "custom " + " ".join(str(p) for p in params)


def resolve_reads(apb, reads):
    """APB program with every open read given the model's value."""
    out = []
    values = iter(reads)
    for op in apb:
        if op[0] == "R":
            addr, value = next(values)
            assert addr == op[1]
            if op[2] is None:
                op = ("R", op[1], value, op[3])
        out.append(op)
    return out


def case_phases(case):
    """``[(apb, chan, vec, prior)]`` of a case, one per reset phase."""
    phases = list(getattr(case, "phases", [])) + [(case.apb, case.chan, case.vec, getattr(case, "prior", []))]
    return [tuple(phase) + ((),) * (4 - len(phase)) for phase in phases]


def write_case(case, out_dir):
    """Run the model on a case and write its folder.

    Every phase starts from reset, so the model predicts each one alone and
    the files hold the phases split by ``reset`` lines.
    """
    files = {"apb": [], "chan": [], "vec": [], "prior": [], "pairing": [], "expect": []}
    records = []
    vectors = 0
    for index, (apb, chan, vec, prior) in enumerate(case_phases(case)):
        phase_records, reads, model = top.run_checked(apb, chan, vec, case.build, case.orders, prior)
        if index:
            for lines in files.values():
                lines.append("reset")
        files["apb"] += [apb_line(op) for op in resolve_reads(apb, reads) if op[0] != "O"]
        files["chan"] += [stream_line(op, case.build) for op in chan if op[0] != "O"]
        files["vec"] += [stream_line(op, case.build) for op in vec if op[0] != "O"]
        files["prior"] += [prior_line(op, case.build) for op in prior if op[0] != "O"]
        files["pairing"] += [pairing_line(entry) for entry in model.pairing]
        files["expect"] += [record_line(r, case.build) for r in phase_records]
        records += phase_records
        vectors += sum(1 for op in vec if op[0] == "T")

    out = Path(out_dir)
    out.mkdir(parents=True, exist_ok=True)
    header = f"# {case.name}\n"
    config = [
        ("build", build_line(case.build)),
        ("latency", case.build.latency),
        ("vectors", vectors),
        ("records", len(records)),
        ("check_latency", int(case.check_latency)),
    ]
    lanes = getattr(case, "ignored_lanes", "zero")
    if lanes != "zero":
        config.append(("ignored_lanes", lanes))
    if getattr(case, "prior_gaps", 0):
        config.append(("prior_gap_pct", case.prior_gaps))
    if case.min_rate:
        config += [("min_rate_num", case.min_rate[0]), ("min_rate_den", case.min_rate[1])]
    stalls = getattr(case, "sink_stalls", [])
    if stalls:
        config.append(("sink_stall", " ".join(f"{n} {c} {v}" for n, c, v in stalls)))
    if getattr(case, "reset_after", None):
        config.append(("reset_after", "{} {}".format(*case.reset_after)))
    deposits = getattr(case, "deposits", [])
    if deposits:
        config.append(("deposit", " ".join(f"{n} {a:03x} {v:08x}" for n, a, v in deposits)))
    if getattr(case, "reset_at", None) is not None:
        config.append(("reset_at", case.reset_at))
    config.append(("timeout", case.timeout_cycles()))
    phases = case_phases(case)
    for phase, first, last, low, high in getattr(case, "spans", []):
        posted = [op[1] for script in phases[phase] for op in script if op[0] == "B"]
        for name in (first, last):
            if posted.count(name) != 1:
                raise top.CaseError(f"cycle check names {name!r}, posted {posted.count(name)} times in phase {phase}")
        config.append(("cycles", f"{phase} {first} {last} {low} {high}"))
    (out / "config.txt").write_text(header + "".join(f"{k} {v}\n" for k, v in config))
    for name, lines in files.items():
        (out / f"{name}.txt").write_text(header + "".join(line + "\n" for line in lines))
    return records


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write a test case folder from a named scenario.")
    parser.add_argument("--case", help="scenario name")
    parser.add_argument("--out", help="output folder")
    parser.add_argument("--list", action="store_true", help="print the scenario names")
    args = parser.parse_args(argv)
    cases = load_cases()
    if args.list:
        print("\n".join(cases.SCENARIOS))
        return 0
    if not args.case or not args.out:
        parser.error("--case and --out are required")
    if args.case not in cases.SCENARIOS:
        parser.error(f"unknown case {args.case!r}")
    case = cases.SCENARIOS[args.case](args.case)
    records = write_case(case, args.out)
    errors = sum(1 for r in records if r.status != top.OK)
    print(f"{args.case}: {len(records)} records ({errors} error records) in {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
