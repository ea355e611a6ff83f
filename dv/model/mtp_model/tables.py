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


def _sections(text):
    """Body text of each section, by title."""
    lines = text.splitlines()
    sections = {}
    title = None
    for index, line in enumerate(lines):
        if index + 1 < len(lines) and set(lines[index + 1].strip()) == {"-"} and len(lines[index + 1].strip()) >= 3:
            title = line.strip()
            sections[title] = []
        elif title is not None:
            sections[title].append(line)
    return {name: "\n".join(body) for name, body in sections.items()}


def _class_figures(text):
    figures = {}
    for match in re.finditer(
        r"\* - (\d)\n\s+- (\d+) MHz\n\s+- ([\d.]+) MHz\n\s+- ([\d.]+)\n\s+- ([\d.]+)", text
    ):
        figures[int(match.group(1))] = {
            "channel_mhz": float(match.group(2)),
            "passband_mhz": float(match.group(3)),
            "ripple_db": float(match.group(4)),
            "rejection_db": float(match.group(5)),
        }
    if len(figures) != 4:
        raise ValueError(f"a filter figure table has {len(figures)} classes, expected 4")
    return figures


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

    sections = _sections(text)
    figures = _class_figures(sections["DUC interpolation filters"])
    match = re.search(r"Passband ripple ([\d.]+) dB up to (\d+) MHz, image rejection ([\d.]+) dB", text)
    hb_figures = {
        "ripple_db": float(match.group(1)),
        "passband_mhz": float(match.group(2)),
        "rejection_db": float(match.group(3)),
    }

    wide = None
    wide_figures = None
    wide_section = next((body for title, body in sections.items() if "400 MHz mode" in title), None)
    if wide_section is not None:
        wide = []
        for cls in range(4):
            taps = blocks[f"Wide class {cls} taps H[0..107]"]
            if taps.size != 108:
                raise ValueError(f"wide class {cls}: {taps.size} taps, expected 108")
            wide.append(taps)
        wide = np.stack(wide)
        wide_figures = _class_figures(wide_section)

    return {
        "duc": np.stack(duc),
        "duc_wide": wide,
        "duc_wide_figures": wide_figures,
        "hb": hb,
        "sin": nco[0:256],
        "cos": nco[256:512],
        "kc": nco[512:768],
        "ks": nco[768:1024],
        "duc_figures": figures,
        "hb_figures": hb_figures,
    }
