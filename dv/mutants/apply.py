#!/usr/bin/env python3
# Applies one table row to a tree by exact text of its line
import sys


def main():
    table, row_id, tree = sys.argv[1:4]
    with open(table) as handle:
        rows = [line.rstrip("\n").split("\t") for line in handle][1:]
    row = next((r for r in rows if r[0] == row_id), None)
    if row is None:
        sys.exit(f"no row {row_id}")
    _, _, path, number, _, old, new, _ = row
    with open(f"{tree}/{path}") as handle:
        lines = handle.read().split("\n")
    where = [i for i, text in enumerate(lines) if text.strip() == old]
    # The drawn line number wins, otherwise the text must be unique in the file
    if int(number) - 1 in where:
        at = int(number) - 1
    elif len(where) == 1:
        at = where[0]
    else:
        sys.exit(3)
    indent = lines[at][:len(lines[at]) - len(lines[at].lstrip())]
    lines[at] = indent + new
    with open(f"{tree}/{path}", "w") as handle:
        handle.write("\n".join(lines))
    print(at + 1)


if __name__ == "__main__":
    main()
