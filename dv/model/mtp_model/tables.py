"""Constant tables, read from the coefficient specification."""

import re
from functools import lru_cache
from pathlib import Path

import numpy as np

SPEC = Path(__file__).resolve().parents[3] / "doc" / "spec" / "coefficients.rst"


def _literal_blocks(text):
    blocks = {}
    lines = text.splitlines()
    for index, line in enumerate(lines):
        if not line.rstrip().endswith("::") or line.startswith(".."):
            continue
        title = line.rstrip()[:-2].strip()
        numbers = []
        for body in lines[index + 1 :]:
            if body.strip() and not body.startswith(" "):
                break
            numbers += [int(token) for token in body.split()]
        blocks[title] = np.array(numbers, dtype=np.int64)
    return blocks


@lru_cache(maxsize=None)
def load(path=SPEC):
    text = Path(path).read_text()
    blocks = _literal_blocks(text)

    duc = []
    for cls in range(4):
        taps = blocks[f"Class {cls} taps h[0..53]"]
        if taps.size != 54:
            raise ValueError(f"class {cls}: {taps.size} taps, expected 54")
        duc.append(taps)

    hb = next(v for k, v in blocks.items() if "Taps g[0..18]" in k)
    if hb.size != 19:
        raise ValueError(f"half-band: {hb.size} taps, expected 19")

    nco = blocks["Entries a = 0..255 of S, C, KC and KS, in that order, eight a line"]
    if nco.size != 4 * 256:
        raise ValueError(f"NCO tables: {nco.size} entries, expected 1024")

    figures = {}
    for match in re.finditer(
        r"\* - (\d)\n\s+- (\d+) MHz\n\s+- ([\d.]+) MHz\n\s+- ([\d.]+)\n\s+- ([\d.]+)", text
    ):
        cls = int(match.group(1))
        figures[cls] = {
            "channel_mhz": float(match.group(2)),
            "passband_mhz": float(match.group(3)),
            "ripple_db": float(match.group(4)),
            "rejection_db": float(match.group(5)),
        }
    match = re.search(r"Passband ripple ([\d.]+) dB up to (\d+) MHz, image rejection ([\d.]+) dB", text)
    hb_figures = {
        "ripple_db": float(match.group(1)),
        "passband_mhz": float(match.group(2)),
        "rejection_db": float(match.group(3)),
    }

    return {
        "duc": np.stack(duc),
        "hb": hb,
        "sin": nco[0:256],
        "cos": nco[256:512],
        "kc": nco[512:768],
        "ks": nco[768:1024],
        "duc_figures": figures,
        "hb_figures": hb_figures,
    }
