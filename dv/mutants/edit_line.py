"""Replaces line LINE of FILE, which must read OLD, by NEW; exits 1 if it does not.
Usage: python3 dv/mutants/edit_line.py FILE LINE OLD NEW"""
import sys

path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if lines[line - 1] != old:
    sys.exit(1)
lines[line - 1] = new
open(path, "w").write("\n".join(lines))
