#!/usr/bin/env python3
"""Expand a tool command file (.f) and report listed sources that do not exist."""

import argparse
import shlex
import sys
from pathlib import Path

# options whose value is the next word
VALUE_OPTIONS = {
    "--top", "--top-module", "-G", "-D", "-U", "-I", "-v", "-y",
    "--libfile", "--libdir", "--timescale", "-Y", "--libext",
}


def strip_comments(text):
    out = []
    for line in text.splitlines():
        for marker in ("//", "#"):
            if marker in line:
                line = line[: line.index(marker)]
        out.append(line)
    return "\n".join(out)


def expand(command_file, root, seen, sources, problems):
    command_file = Path(command_file)
    if not command_file.is_file():
        problems.append(f"missing command file: {command_file}")
        return
    key = command_file.resolve()
    if key in seen:
        problems.append(f"command file included twice: {command_file}")
        return
    seen.add(key)
    words = shlex.split(strip_comments(command_file.read_text()))
    index = 0
    while index < len(words):
        word = words[index]
        index += 1
        if word in ("-f", "-F"):
            if index >= len(words):
                problems.append(f"{command_file}: {word} without a file")
                break
            name = words[index]
            index += 1
            base = command_file.parent if word == "-F" else root
            expand(base / name, root, seen, sources, problems)
        elif word in VALUE_OPTIONS:
            index += 1
        elif word.startswith("-") or word.startswith("+"):
            continue
        else:
            path = root / word
            sources.append(word)
            if not path.is_file():
                problems.append(f"{command_file}: missing source {word}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("command_files", nargs="+")
    parser.add_argument("--root", default=".")
    parser.add_argument("--list", action="store_true", help="print the sources")
    args = parser.parse_args()

    root = Path(args.root)
    seen, sources, problems = set(), [], []
    for command_file in args.command_files:
        expand(root / command_file, root, seen, sources, problems)

    if args.list:
        print("\n".join(sources))
    for problem in problems:
        print(f"error: {problem}", file=sys.stderr)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
