"""Mutant table rows and the search for a row's line in a source file."""

import re

# Lines a row may drift from its recorded line number before it counts as lost
WINDOW = 60


def squeeze(text):
    """Collapse runs of blanks, so that alignment changes do not hide a line."""
    return re.sub(r"\s+", " ", text).strip()


def read_table(path):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != 7:
                raise SystemExit(f"{path}:{number}: expected 7 fields, found {len(fields)}")
            rows.append(fields)
    return rows


def locate(lines, line, old, loose=False, window=WINDOW):
    """Return the index of the row's line in lines, or raise LookupError with the reason.

    The recorded line wins when it still holds the old text. Otherwise the nearest line
    within the window that holds it is taken, and two equally near lines are an error.
    With loose set, lines are compared with their blanks collapsed.
    """
    same = (lambda text: squeeze(text) == squeeze(old)) if loose else (lambda text: text == old)
    index = int(line) - 1
    if 0 <= index < len(lines) and same(lines[index]):
        return index
    found = [number for number in range(max(0, index - window), min(len(lines), index + window + 1))
             if same(lines[number])]
    if not found:
        raise LookupError(f"old text not found within {window} lines of line {line}")
    found.sort(key=lambda number: abs(number - index))
    if len(found) > 1 and abs(found[0] - index) == abs(found[1] - index):
        raise LookupError(f"old text found at lines {found[0] + 1} and {found[1] + 1}, "
                          f"equally near line {line}")
    return found[0]


def write_table(path, header, rows):
    with open(path, "w") as handle:
        handle.write(header)
        for row in rows:
            handle.write("\t".join(row) + "\n")
