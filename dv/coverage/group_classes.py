#!/usr/bin/env python3
"""Group a Verilator build's C++ files for its make call."""

import argparse
import pathlib
import re

FUNCTION = re.compile(r"^[A-Za-z].*\)\s*(const\s*)?\{\s*$")


def class_list(text, name):
    """Names that the class list adds to one variable."""
    names = []
    for block in re.findall(rf"^{name} \+= \\\n((?:  \S+ \\\n)*)", text, re.MULTILINE):
        names += block.split()[::2]
    return names


def process_only(path):
    """Whether every function of a file is a testbench process: a coroutine or a
    piece of an initial block."""
    found = False
    for line in path.read_text(errors="replace").splitlines():
        if FUNCTION.match(line):
            found = True
            if not (line.startswith("VlCoroutine") or "___eval_initial__" in line):
                return False
    return found


def pack(names, sizes, count, stem, folder):
    """Join the files into at most about count groups of similar size, in their
    order; a file larger than a group stands alone."""
    if not names:
        return []
    target = max(1, sum(sizes[n] for n in names) // max(1, count))
    groups, current, size = [], [], 0
    for name in names:
        if current and size + sizes[name] > target:
            groups.append(current)
            current, size = [], 0
        current.append(name)
        size += sizes[name]
    groups.append(current)

    written = []
    for index, members in enumerate(groups):
        if len(members) == 1:
            written.append(members[0])
            continue
        group = f"{stem}_{index}"
        text = "// Verilated -*- C++ -*-\n" + "".join(f'#include "{m}.cpp"\n' for m in members)
        (folder / f"{group}.cpp").write_text(text)
        written.append(group)
    return written


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder", type=pathlib.Path)
    parser.add_argument("prefix")
    parser.add_argument("--groups", type=int, default=16)
    args = parser.parse_args()
    folder = args.folder
    text = (folder / f"{args.prefix}_classes.mk").read_text()
    fast = class_list(text, "VM_CLASSES_FAST")
    slow = class_list(text, "VM_CLASSES_SLOW")
    sizes = {n: (folder / f"{n}.cpp").stat().st_size for n in fast + slow}

    # Move the testbench processes to the construction code's level
    processes = [n for n in fast if n != args.prefix and process_only(folder / f"{n}.cpp")]
    fast = [n for n in fast if n not in processes]
    slow = processes + slow

    # Share the groups by compile effort, taking code at -O0 as a fifth of -O1
    fast_bytes = sum(sizes[n] for n in fast)
    slow_bytes = sum(sizes[n] for n in slow) / 5
    fast_groups = max(1, round(args.groups * fast_bytes / max(1, fast_bytes + slow_bytes)))
    slow_groups = max(1, args.groups - fast_groups)
    fast = pack(fast, sizes, fast_groups, f"{args.prefix}__fast_group", folder)
    slow = pack(slow, sizes, slow_groups, f"{args.prefix}__slow_group", folder)

    print(f"VM_CLASSES_FAST={' '.join(fast)}")
    print(f"VM_CLASSES_SLOW={' '.join(slow)}")
    print(f"# {len(processes)} files of testbench processes moved to the construction level, "
          f"{sum(sizes[n] for n in processes) // 1000000} MB")


if __name__ == "__main__":
    main()
