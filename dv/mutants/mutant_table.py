# Reading and writing the mutant table (doc/mutants.rst)

import re
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
COLUMNS = ["id", "unit", "where", "class", "old", "new", "test", "result"]
HEADINGS = ["Id", "Unit", "File:line", "Class", "Old text", "New text", "Test", "Result"]
LITERAL = {"where", "old", "new", "test"}

HEADER = """\
Mutation testing
================

Every row of the table below is a deliberate test bug. It changes one line of the RTL, and
``dv/mutants/run`` applies it to a copy of the repository's tracked files in ``mutants/`` under
the build folder and runs the row's test there with the simulator only. The product sources
never carry a mutant.

The lines are drawn by ``dv/mutants/draw`` with ``shuf`` and a fixed seed, half from control
logic (conditions, state, handshakes, counters and compares) and half from data paths. The
same seed picks each row's operator from the fixed list in the draw script. Comments,
declarations, port lists, assertion macros, verification-only code, elaboration checks,
reset tests and ``unused_`` lint sinks are never drawn.

A unit is normally the set of files in its folder under ``rtl``, and its rows run its own unit
test. The SECDED coder (unit ecc) runs ``test-common-secded`` and the top level runs
``test-cls-sim``. The error log with its event merge (unit log) and the bank scrubber (unit
scrub) sit in the folders of ecc and tss but are drawn as units of their own, which run
``test-ecc`` and ``test-tss``. The SA lifetimes (unit life) have no testbench of their own.
The sme_seq testbench contains them, so their rows run ``test-seq``. The SA command engine
(``rtl/seq/sme_seq_cmd.sv``) is instantiated only by the top level, and its rows run the top
level's directed SA command test ``test-top-sim-sa_commands.1``.

A row is killed when its test prints a ``FAIL`` line, an assertion fails or the testbench's
cycle watchdog expires. A compile error (no build) or a wall-clock time-out is not a kill.
Before the rows, each test is run once unmutated and must pass.

A surviving row gets a new test or a proof of equivalence with eqy or mcy. The result cell of
a proved row reads ``equivalent:`` followed by the path of its committed proof script, and the
cell of a waived row reads ``waived:`` followed by the reason. At most two rows may be waived.
``make mutants`` runs the rows of the units named in ``MUTANT_UNITS`` and fails on every other
survivor, and on every row that did not build, timed out or whose line is gone.

Later draws only add rows. A row leaves the table only when it does not build or its line is
gone.

Draws
-----

.. list-table::
   :header-rows: 1

   * - Seed
     - Rows
     - Units

Mutants
-------

.. list-table::
   :header-rows: 1
   :widths: 5 6 24 7 25 25 8 10

""" + "".join(f"   {'*' if i == 0 else ' '} - {h}\n" for i, h in enumerate(HEADINGS))


def tracked_files():
    out = subprocess.run(["git", "-C", str(ROOT), "ls-files", "-z"], check=True,
                         capture_output=True, text=True).stdout
    return [name for name in out.split("\0") if name]


def cell_text(column, text):
    if column in LITERAL and text:
        return f"``{text}``"
    return text


def cell_value(text):
    match = re.fullmatch(r"``(.*)``", text)
    return match.group(1) if match else text


def read_rows(path):
    """Rows of the Mutants table, each a dict that also holds the line number of its cells."""
    lines = Path(path).read_text().splitlines()
    start = lines.index("Mutants")
    rows, cells = [], None
    for number, line in enumerate(lines[start:], start):
        match = re.match(r"   ([* ]) -(?: (.*))?$", line)
        if not match:
            continue
        if match.group(1) == "*":
            cells = []
            rows.append(cells)
        cells.append((number, cell_value((match.group(2) or "").strip())))
    table = []
    for cells in rows[1:]:
        if len(cells) != len(COLUMNS):
            raise SystemExit(f"{path}: row {cells[0][1]} has {len(cells)} cells")
        row = {column: value for column, (_, value) in zip(COLUMNS, cells)}
        row["result_line"] = cells[-1][0]
        row["file"], row["line"] = row["where"].rsplit(":", 1)
        row["line"] = int(row["line"])
        table.append(row)
    return table


def row_text(row):
    return "".join(f"   {'*' if i == 0 else ' '} -{' ' if row[c] else ''}{cell_text(c, row[c])}\n"
                   for i, c in enumerate(COLUMNS))


def set_result(path, row, result):
    # Find the row again, because the table may have been edited while its run was going.
    found = [cells for cells in read_rows(path) if cells["id"] == row["id"]]
    if not found:
        raise SystemExit(f"{path}: row {row['id']} is gone")
    lines = Path(path).read_text().splitlines(keepends=True)
    lines[found[0]["result_line"]] = f"     - {result}\n" if result else "     -\n"
    Path(path).write_text("".join(lines))
