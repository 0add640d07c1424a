# =============================================================================
# figures.py : measured figures printed and collected for make test
# =============================================================================

import os
from pathlib import Path


def report(line):
    """Print one measured figure and add it to the build folder's list."""
    print(line)
    build = os.environ.get("PDM_BUILD_DIR")
    if build:
        with open(Path(build) / "figures.txt", "a", encoding="utf-8") as listing:
            listing.write(line + "\n")
