#!/usr/bin/env python3
# Usage: patch_line.py [--select N] FILE OLD NEW, replaces the one line of
# FILE whose text is OLD. With --select N the line takes NEW only while the
# mutant selector ob_mutant_pkg::sel is N, and OLD otherwise, so one build
# can hold several mutants. It exits with 2 when the line has no such form.
import re
import sys

args = sys.argv[1:]
select = None
if args[:1] == ["--select"]:
    select = int(args[1])
    args = args[2:]
path, old, new = args[0], args[1].strip(), args[2].strip()
with open(path) as f:
    lines = f.read().split("\n")
hits = [n for n, line in enumerate(lines) if line.strip() == old]
if len(hits) != 1:
    print("old text found %d times in %s" % (len(hits), path))
    sys.exit(1)
n = hits[0]

# SELECTED FORMS
# An assignment or a net declaration with one keeps its target and chooses
# the right side. A statement in a procedural block becomes an if-else.
if select is not None:
    guard = "(ob_mutant_pkg::sel == %d)" % select
    split = re.compile(r"^((?:assign\s+|wire\b)[^=]*?[^=!<>])=(?!=)(.*);$")
    old_parts, new_parts = split.match(old), split.match(new)
    if old_parts or new_parts:
        if not (old_parts and new_parts) or old_parts.group(1).strip() != new_parts.group(1).strip():
            print("no selected form: the targets of OLD and NEW differ")
            sys.exit(2)
        new = "%s= %s ? (%s) : (%s);" % (old_parts.group(1), guard, new_parts.group(2).strip(),
                                         old_parts.group(2).strip())
    elif re.match(r"^[A-Za-z_][\w\[\]`:+\- ]*<?=[^=].*;$", old) and new.endswith(";"):
        new = "if %s %s else %s" % (guard, new, old)
    else:
        print("no selected form for: " + old)
        sys.exit(2)

lines[n] = lines[n][: len(lines[n]) - len(lines[n].lstrip())] + new
with open(path, "w") as f:
    f.write("\n".join(lines))
