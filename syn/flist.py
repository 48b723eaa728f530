#!/usr/bin/env python3
"""Expand a Verilog file list into its source files or include directories."""

import argparse
import os
import sys


def tokens(path):
    if not os.path.isfile(path):
        sys.exit(f"flist: file list {path} is missing")
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.split("//", 1)[0]
            yield from line.split()


def expand(path, root, files, incdirs, defines):
    words = iter(tokens(path))
    for word in words:
        if word in ("-f", "-F"):
            nested = next(words)
            base = os.path.dirname(path) if word == "-F" else root
            expand(os.path.join(base, nested), root, files, incdirs, defines)
        elif word.startswith("+incdir+"):
            for directory in word[len("+incdir+"):].split("+"):
                if directory:
                    incdirs.append(os.path.join(root, directory))
        elif word.startswith("+define+"):
            defines.extend(d for d in word[len("+define+"):].split("+") if d)
        elif word.startswith("-"):
            sys.exit(f"flist: {path}: option {word} is not supported")
        else:
            files.append(os.path.join(root, word))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("flist", help="file list, with paths relative to the root")
    parser.add_argument("--root", default=".", help="folder the paths are relative to")
    parser.add_argument("--incdirs", action="store_true", help="print include directories")
    parser.add_argument("--defines", action="store_true", help="print defines")
    args = parser.parse_args()

    root = os.path.abspath(args.root)
    files, incdirs, defines = [], [], []
    expand(os.path.join(root, args.flist), root, files, incdirs, defines)
    missing = [name for name in files if not os.path.isfile(name)]
    if missing:
        sys.exit("flist: missing " + " ".join(missing))

    if args.incdirs:
        result = incdirs
    elif args.defines:
        result = defines
    else:
        result = files
    print(" ".join(dict.fromkeys(result)))


if __name__ == "__main__":
    main()
