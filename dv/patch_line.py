#!/usr/bin/env python3
# Usage: patch_line.py FILE OLD NEW, replaces the one line of FILE whose text is OLD.
import sys

path, old, new = sys.argv[1], sys.argv[2].strip(), sys.argv[3].strip()
with open(path) as f:
    lines = f.read().split("\n")
hits = [n for n, line in enumerate(lines) if line.strip() == old]
if len(hits) != 1:
    print("old text found %d times in %s" % (len(hits), path))
    sys.exit(1)
n = hits[0]
lines[n] = lines[n][: len(lines[n]) - len(lines[n].lstrip())] + new
with open(path, "w") as f:
    f.write("\n".join(lines))
