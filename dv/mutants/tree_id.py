#!/usr/bin/env python3
"""Print a fingerprint of the source tree that a test result depends on.

make test stamps every result with it, and run.py reuses a result as a
mutant baseline only when the stamp matches the tree it mutates. The mutant
folder is left out, because run.py rewrites the table while it runs.
"""

import hashlib
import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
SKIP_NAMES = {".git", "build", "__pycache__", "sim_build", "results.xml"}
SKIP_FOLDERS = {pathlib.Path("dv/mutants")}


def tree_id(root=ROOT):
    root = pathlib.Path(root)
    digest = hashlib.sha256()
    pending = [root]
    files = []
    while pending:
        folder = pending.pop()
        for entry in folder.iterdir():
            if entry.name in SKIP_NAMES or entry.suffix == ".pyc":
                continue
            if entry.relative_to(root) in SKIP_FOLDERS:
                continue
            if entry.is_dir() and not entry.is_symlink():
                pending.append(entry)
            elif entry.is_file():
                files.append(entry)
    for path in sorted(files):
        digest.update(str(path.relative_to(root)).encode() + b"\0")
        digest.update(hashlib.sha256(path.read_bytes()).digest())
    return digest.hexdigest()[:16]


if __name__ == "__main__":
    print(tree_id(sys.argv[1] if len(sys.argv) > 1 else ROOT))
