#!/usr/bin/env python3
"""Print the git blob hash and path of every source that a layout of one module reads."""
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
# the constraints, the flow settings and the scripts that the flow runs shape
# every row as much as its RTL does
LAYOUT_FILES = ["syn/constraint.sdc", "syn/config.mk", "syn/hold_buffers.tcl"]
WORD = re.compile(r"\b((?:cuwb|fakeregfile)_\w+)\b")


def sources():
    listed = subprocess.run([str(ROOT / "scripts/flist"), "rtl/cuwb.f"], check=True, capture_output=True,
                            text=True).stdout.split()
    files = {}
    for path in listed + [str(p.relative_to(ROOT)) for p in (ROOT / "syn").glob("*.sv")]:
        files[Path(path).stem] = path
    return files


def depends(top, files):
    seen, todo = set(), [top]
    while todo:
        name = todo.pop()
        if name in seen or name not in files:
            continue
        seen.add(name)
        text = re.sub(r"//.*", "", (ROOT / files[name]).read_text())
        todo.extend(WORD.findall(text))
    return sorted(files[name] for name in seen)


def main():
    files = sources()
    if sys.argv[1] not in files:
        sys.exit(f"pnr_sources: no source for {sys.argv[1]}")
    for path in depends(sys.argv[1], files) + LAYOUT_FILES:
        blob = subprocess.run(["git", "hash-object", path], cwd=ROOT, check=True, capture_output=True,
                              text=True).stdout.strip()
        print(blob, path)


if __name__ == "__main__":
    main()
