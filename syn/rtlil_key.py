"""Cache key of one elaborated module: its RTLIL without the build-wide numbering, and its sources.

Elaboration numbers internal names across the whole build, so the same module gets other
names when anything else changes. The key replaces those names, sorts the lines of each
module, and adds the text of every source file that the module's cells point to.
"""

import hashlib
import re
import sys
from pathlib import Path

AUTO_NAME = re.compile(r"\$[A-Za-z_]*\$?\d+")
SOURCE = re.compile(r'attribute \\src "([^"]*)"')


def main():
    rtlil = Path(sys.argv[1]).read_text()
    digest = hashlib.sha256()
    for line in sys.argv[2:]:
        digest.update(line.encode() + b"\n")

    lines = [AUTO_NAME.sub("$", line) for line in rtlil.splitlines() if not line.startswith("autoidx ")]
    for line in sorted(lines):
        digest.update(line.encode() + b"\n")

    sources = set()
    for value in SOURCE.findall(rtlil):
        for location in value.split("|"):
            sources.add(location.rsplit(":", 1)[0])
    for source in sorted(sources):
        digest.update(source.encode() + b"\n" + Path(source).read_bytes())

    print(digest.hexdigest()[:16])


if __name__ == "__main__":
    main()
