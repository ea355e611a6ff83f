import os
import sys
from pathlib import Path

# OpenBLAS starts a thread per core for every small vector operation. Beside other workers a
# 32,768-sample NMSE took 86 ms instead of 0.25 ms, so the tests and their simulators keep to
# one thread each. This is set before numpy is first imported.
for name in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(name, "1")

DV = Path(__file__).resolve().parent
for sub in ("", "model", "harness"):
    path = str(DV / sub)
    if path not in sys.path:
        sys.path.insert(0, path)

DURATIONS = DV / "durations.tsv"

# A test missing from the table is taken to be this long, in seconds
UNKNOWN_SECONDS = 60.0


def read_durations():
    seconds = {}
    if not DURATIONS.exists():
        return seconds
    for line in DURATIONS.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        node, value = line.rsplit("\t", 1)
        seconds[node] = float(value)
    return seconds


def blocks_of_worksteal(count, workers):
    """Sizes of the first chunks that pytest-xdist's worksteal scheduler hands to each worker."""
    sizes = []
    left = count
    for index in range(workers):
        size = left // (workers - index)
        sizes.append(size)
        left -= size
    return sizes


def pytest_collection_modifyitems(session, config, items):
    # Under xdist every worker sorts the same way, so the collections still agree. Worksteal
    # gives each worker one contiguous chunk and steals from the end of a chunk, so we pack the
    # chunks longest first and balance their sums, and the long tests start at once. The
    # workers see no --dist option, so this packing is done for every xdist run.
    workers = int(os.environ.get("PYTEST_XDIST_WORKER_COUNT", "1"))
    if workers < 2 or len(items) < 2:
        return
    table = read_durations()
    ordered = sorted(items, key=lambda item: -table.get(item.nodeid, UNKNOWN_SECONDS))
    sizes = blocks_of_worksteal(len(items), workers)
    blocks = [[] for _ in sizes]
    loads = [0.0] * len(sizes)
    for item in ordered:
        open_blocks = [index for index, block in enumerate(blocks) if len(block) < sizes[index]]
        index = min(open_blocks, key=lambda number: loads[number])
        blocks[index].append(item)
        loads[index] += table.get(item.nodeid, UNKNOWN_SECONDS)
    items[:] = [item for block in blocks for item in block]
