"""Where the benches of a test list leave their coverage data, and the record of each bench's run.

Every unit bench and top-level test writes its data into a folder of its own under DIR/data. The test
runner empties that folder before the run and afterwards writes DIR/runs/<target>.txt with the exit
status, the log and a digest of the sources the data came from. The report merges only the data of
benches whose record matches the current sources.
"""
import hashlib
import pathlib
import shutil

ROOT = pathlib.Path(__file__).resolve().parents[2]

# reference model runs and the code table check simulate no RTL, and the target runs on the RTL are
# not coverage runs
NOT_BENCHES = ("test-model-", "test-targets-", "test-ldpc-codes")

# what the data of a bench depends on
SOURCES = ["rtl", "dv/tb", "dv/unit", "dv/tests", "dv/model/cnrmodel", "dv/coverage/cnr_rx_cover.sv",
           "dv/coverage/verilate.py", "dv/coverage/coverage.mk", "Makefile"]


def is_bench(target):
    return target.startswith("test-") and not target.startswith(NOT_BENCHES)


def data_dir(folder, target):
    return pathlib.Path(folder) / "data" / target


def record_path(folder, target):
    return pathlib.Path(folder) / "runs" / f"{target}.txt"


def fingerprint():
    digest = hashlib.sha256()
    for name in SOURCES:
        path = ROOT / name
        files = sorted(path.rglob("*")) if path.is_dir() else [path]
        for item in files:
            if item.is_file() and "__pycache__" not in item.parts:
                digest.update(item.relative_to(ROOT).as_posix().encode() + b"\0")
                digest.update(item.read_bytes())
    return digest.hexdigest()


def start(folder, target):
    record_path(folder, target).unlink(missing_ok=True)
    shutil.rmtree(data_dir(folder, target), ignore_errors=True)
    data_dir(folder, target).mkdir(parents=True)


def finish(folder, target, code, log, digest):
    path = record_path(folder, target)
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text(f"{code}\t{log}\t{digest}\n")


def read_record(folder, target):
    """(exit status, log, digest) of the bench's last run, or None."""
    path = record_path(folder, target)
    if not path.exists():
        return None
    code, log, digest = path.read_text().rstrip("\n").split("\t")
    return code, log, digest


def data_files(folder, target):
    return sorted(path for path in data_dir(folder, target).rglob("*.dat") if path.stat().st_size)
