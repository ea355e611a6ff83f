#!/usr/bin/env python3
"""Print the passed, failed and known-issue counts of a JUnit XML file; a missing file is one failure."""

import sys
import xml.etree.ElementTree as ElementTree

try:
    root = ElementTree.parse(sys.argv[1]).getroot()
except (OSError, ElementTree.ParseError):
    print(0, 1, 0)
    sys.exit(0)

passed = failed = known = 0
for case in root.iter("testcase"):
    outcome = {child.tag for child in case}
    if outcome & {"failure", "error"}:
        failed += 1
    elif "skipped" in outcome:
        # An expected failure from the known-issues list is reported as skipped by pytest.
        message = " ".join(child.get("message", "") for child in case if child.tag == "skipped")
        if "known issue" in message:
            known += 1
        else:
            failed += 1
    else:
        passed += 1
print(passed, failed, known)
