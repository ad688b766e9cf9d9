#!/usr/bin/env python3
import pathlib
import sys

path, old, new = pathlib.Path(sys.argv[1]), sys.argv[2], sys.argv[3]
text = path.read_text()
if text.count(old) != 1:
    sys.exit(f"{path}: expected one occurrence of {old!r}, found {text.count(old)}")
path.write_text(text.replace(old, new))
print(f"{path.name}: {old!r} -> {new!r}")
