#!/usr/bin/env python3
import re
import shlex
import sys
from pathlib import Path


def expand(command_file, seen, sources, problems):
    if not command_file.is_file() or command_file.resolve() in seen:
        problems.append(f"missing or repeated command file: {command_file}")
        return
    seen.add(command_file.resolve())
    words = iter(shlex.split(re.sub(r"//.*", "", command_file.read_text())))
    for word in words:
        if word == "-f":
            expand(Path(next(words, "")), seen, sources, problems)
        elif word == "--top":
            next(words, None)
        elif not word.startswith(("-", "+")):
            sources.append(word)
            if not Path(word).is_file():
                problems.append(f"{command_file}: missing source {word}")


seen, sources, problems = set(), [], []
for argument in sys.argv[1:]:
    if argument != "--list":
        expand(Path(argument), seen, sources, problems)
if "--list" in sys.argv:
    print("\n".join(sources))
for problem in problems:
    print(f"error: {problem}", file=sys.stderr)
sys.exit(1 if problems else 0)
