#!/usr/bin/env python3
# Flatten a Verilog file list

import os
import sys


def expand(path, relative_to_list, incdirs):
    base = os.path.dirname(os.path.abspath(path))
    files = []
    with open(path) as handle:
        for raw in handle:
            line = raw.split("//")[0].strip()
            if not line or line.startswith("#"):
                continue

            # Resolve include directories against the list that names them
            if line.startswith("+incdir+"):
                for directory in line[len("+incdir+"):].split("+"):
                    if directory:
                        incdirs.append(os.path.join(base, directory))
                continue

            # Nest -F lists relative to themselves and -f lists as written
            if line.startswith("-F") or line.startswith("-f"):
                nested = line[2:].strip()
                if line.startswith("-F"):
                    nested = os.path.join(base, nested)
                files.extend(expand(nested, line.startswith("-F"), incdirs))
                continue

            files.append(os.path.join(base, line) if relative_to_list else os.path.abspath(line))
    return files


if __name__ == "__main__":
    if len(sys.argv) != 3 or sys.argv[1] not in ("--files", "--incdirs"):
        sys.exit("usage: filelist.py --files|--incdirs <file list>")
    incdirs = []
    files = expand(sys.argv[2], True, incdirs)
    missing = [name for name in files if not os.path.isfile(name)]
    if missing:
        sys.exit("filelist.py: missing " + " ".join(missing))
    print(" ".join(files if sys.argv[1] == "--files" else incdirs))
