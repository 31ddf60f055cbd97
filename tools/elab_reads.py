#!/usr/bin/env python3
# ============================================================================
# elab_reads.py : fails elaboration on unlisted reads past an array end
# ============================================================================
"""Reads the output of gatesyn lint on stdin and passes it through.

Every SV-276 warning (a read that can pass the end of an array) must match an
entry of the list named on the command line, by file and by the array's own
name (the last part of the hierarchical name that gatesyn prints). The list
has one entry a line, "file | array | reason", and # starts a comment.

Exit 0 when every warning is listed, 1 when one is not or a warning line
cannot be parsed, 2 when the list cannot be read.
"""
import os
import re
import sys

WARNING = re.compile(r"^Warning: \[SV-276\] (?P<file>[^:\s]+):(?P<line>\d+): "
                     r"this read of (?P<array>[\w.$\\]+) can pass the end of \[[^\]]*\]")


def load_list(path):
    entries = {}
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.split("#", 1)[0].strip()
            if not text:
                continue
            fields = [field.strip() for field in text.split("|")]
            if len(fields) != 3 or not all(fields):
                raise ValueError(f"{path}:{number}: expected 'file | array | reason'")
            if not os.path.isfile(fields[0]):
                raise ValueError(f"{path}:{number}: no file {fields[0]}")
            entries[(fields[0], fields[1])] = fields[2]
    return entries


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: elab_reads.py LIST < gatesyn-output")
    try:
        listed = load_list(sys.argv[1])
    except (OSError, ValueError) as error:
        print(f"elab: {error}")
        return 2

    seen = set()
    unlisted = []
    unparsed = []
    for text in sys.stdin:
        sys.stdout.write(text)
        if "SV-276" not in text:
            continue
        match = WARNING.match(text.strip())
        if not match:
            unparsed.append(text.strip())
            continue
        key = (match.group("file"), match.group("array").split(".")[-1])
        seen.add(key)
        if key not in listed:
            unlisted.append(f"{key[0]}:{match.group('line')} {key[1]}")

    for text in unparsed:
        print(f"elab: cannot parse: {text}")
    for text in unlisted:
        print(f"elab: read past an array end, not in {sys.argv[1]}: {text}")
    for key in sorted(set(listed) - seen):
        print(f"elab: listed read no longer reported: {key[0]} {key[1]}")
    return 1 if unlisted or unparsed else 0


if __name__ == "__main__":
    sys.exit(main())
