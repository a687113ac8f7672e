# Mutant table

import re
from pathlib import Path

COLUMNS = ["Id", "Unit", "File", "Line", "Kind", "Operator", "Old text", "New text", "Test",
           "Status", "Reason"]
KEYS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "status", "reason"]
LITERAL = {"old", "new"}

# Unit names and their RTL file prefixes
UNITS = {"axi": "chx_axi_", "tag_pipe": "chx_tag_pipe", "data_array": "chx_data_array",
         "tracker": "chx_tracker", "snoop_engine": "chx_snoop_engine",
         "evict_engine": "chx_evict_engine", "host_if": "chx_host_if", "ctrl": "chx_ctrl"}

# Title and directive of a new table; an existing table keeps its own text
PREAMBLE = "Mutants\n=======\n\n.. list-table::\n   :header-rows: 1\n\n"


def unit_of(path):
    name = Path(path).name
    return next((unit for unit, prefix in UNITS.items() if name.startswith(prefix)), None)


def read_table(path):
    rows, cells = [], None
    for text in Path(path).read_text().splitlines():
        if text.startswith("   * -"):
            cells = [text[6:].strip()]
            rows.append(cells)
        elif text.startswith("     -") and cells is not None:
            cells.append(text[6:].strip())
    if not rows or rows[0] != COLUMNS:
        raise ValueError(f"{path}: no table with the columns {', '.join(COLUMNS)}")
    table = []
    for cells in rows[1:]:
        if len(cells) != len(KEYS):
            raise ValueError(f"{path}: row {cells[0]} has {len(cells)} cells")
        row = dict(zip(KEYS, cells))
        for key in LITERAL:
            row[key] = re.sub(r"^``(.*)``$", r"\1", row[key])
        row["line"] = int(row["line"])
        table.append(row)
    return table


def write_table(path, rows):
    header = dict(zip(KEYS, COLUMNS))
    lines = []
    for row in [header] + rows:
        for index, key in enumerate(KEYS):
            value = str(row[key])
            if key in LITERAL and row is not header:
                value = f"``{value}``"
            lines.append(("   * -" if index == 0 else "     -") + (f" {value}" if value else ""))
    text = Path(path).read_text() if Path(path).is_file() else PREAMBLE
    preamble = text[:text.find("   * -")] if "   * -" in text else PREAMBLE
    Path(path).write_text(preamble + "\n".join(lines) + "\n")


def read_tests(path):
    tests = {}
    for text in Path(path).read_text().splitlines():
        words = text.split()
        if words and not words[0].startswith("#"):
            tests[words[0].removeprefix("known:")] = words
    return tests
