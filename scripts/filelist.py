#!/usr/bin/env python3
# =============================================================================
# filelist.py : sources and include folders of a file list
# =============================================================================

import argparse
import sys
from pathlib import Path


def read(path, root, sources=None, incdirs=None):
    """Sources and include folders, relative to root, with -f lists followed."""
    sources = [] if sources is None else sources
    incdirs = [] if incdirs is None else incdirs
    for number, raw in enumerate((root / path).read_text().splitlines(), 1):
        line = raw.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            read(line[3:].strip(), root, sources, incdirs)
        elif line.startswith("+incdir+"):
            for folder in line[len("+incdir+"):].split("+"):
                if folder and folder not in incdirs:
                    incdirs.append(folder)
        elif line.startswith(("-", "+")):
            raise ValueError(f"{path}:{number}: unsupported option {line}")
        elif line not in sources:
            sources.append(line)
    return sources, incdirs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("filelist", help="file list, relative to the repository")
    parser.add_argument("--incdirs", action="store_true", help="print the include folders")
    parser.add_argument("--root", type=Path, default=Path(__file__).resolve().parents[1])
    args = parser.parse_args()
    try:
        sources, incdirs = read(args.filelist, args.root)
    except (OSError, ValueError) as error:
        print(f"filelist: {error}", file=sys.stderr)
        return 1
    for entry in incdirs if args.incdirs else sources:
        print(entry)
    return 0


if __name__ == "__main__":
    sys.exit(main())
