# Mutant table and unit map

import glob
import os

TABLE = "dv/mutants/mutants.tsv"
REMOVED = "dv/mutants/removed.tsv"
SEED = "dv/mutants/seed.bin"

COLUMNS = ("id", "unit", "file", "line", "class", "operator", "old", "new", "test", "outcome", "note")
REMOVED_COLUMNS = COLUMNS

TABLE_HEADER = (
    "# Mutant table: deliberate test bugs. Each row is a one-line fault that",
    "# dv/mutants/run_mutants.py applies to a copy of rtl/ and dv/ in the build",
    "# folder, never to the design itself. Rows are written by",
    "# dv/mutants/draw_mutants.py, the outcome column by run_mutants.py --record.",
    "# A note of the form 'waived: REASON' or 'equivalent: PROOF' is hand-written,",
    "# and so is the test of a survivor that a newer test catches.",
)

REMOVED_HEADER = (
    "# Rows removed from the mutant table because the mutant did not build or its",
    "# line is gone. A later draw skips these lines. Written by",
    "# dv/mutants/draw_mutants.py --add.",
)

# Units, their files and the test that should catch a fault in them
UNITS = (
    ("intake", ("rtl/tcms_intake.sv",), "top_gaps_backpressure"),
    ("hash", ("rtl/tcms_hash.sv",), "hash_large"),
    ("scoreboard", ("rtl/tcms_scoreboard.sv", "rtl/tcms_sb_*.sv"), "core_random_zipf"),
    ("bank_ctrl", ("rtl/tcms_bank_ctrl.sv", "rtl/tcms_bank.sv"), "core_random_zipf"),
    ("update", ("rtl/tcms_update.sv",), "tcms_update_unit"),
    ("epoch", ("rtl/tcms_epoch.sv",), "top_swap_sources"),
    ("drain", ("rtl/tcms_drain.sv",), "drain_large"),
    ("reporter", ("rtl/tcms_reporter.sv", "rtl/tcms_hh_filter.sv"), "reporter_large"),
    ("regs", ("rtl/tcms_regs.sv",), "top_apb_regs"),
)

# Units of the stateful stage, whose mutants stand in a table of their own
SALU_UNITS = (
    ("salu_decode", ("rtl/salu/tcms_salu_decode.sv",), "salu_random_dense_small_1"),
    ("salu_hazard", ("rtl/salu/tcms_salu_hazard.sv",), "salu_target_reads_writes_small"),
    ("salu_execute", ("rtl/salu/tcms_salu_execute.sv",), "salu_random_dense_small_1"),
    ("salu_alu", ("rtl/salu/tcms_salu_alu.sv", "rtl/salu/tcms_salu_result.sv"), "salu_alu_small"),
    ("salu_array", ("rtl/salu/tcms_salu_array.sv",), "salu_random_dense_small_1"),
    ("salu_access", ("rtl/salu/tcms_salu_access.sv",), "salu_bubbles_small"),
    ("salu_regs", ("rtl/salu/tcms_salu_regs.sv",), "salu_registers_small"),
    ("salu_top", ("rtl/salu/tcms_salu_top.sv",), "salu_random_dense_small_1"),
)

# Units of the LPM lookup, whose mutants stand in a table of their own
LPM_UNITS = (
    ("lpm_hash", ("rtl/lpm/tcms_lpm_hash.sv",), "lpm_hash_small"),
    ("lpm_direct", ("rtl/lpm/tcms_lpm_direct.sv",), "lpm_random_full_small_2"),
    ("lpm_segment", ("rtl/lpm/tcms_lpm_segment.sv",), "lpm_random_full_small_2"),
    ("lpm_match", ("rtl/lpm/tcms_lpm_match.sv",), "lpm_random_full_small_2"),
    ("lpm_route", ("rtl/lpm/tcms_lpm_route.sv",), "lpm_random_full_small_2"),
    ("lpm_engine", ("rtl/lpm/tcms_lpm_engine*.sv",), "lpm_engine_random_small_1"),
    ("lpm_regs", ("rtl/lpm/tcms_lpm_regs.sv",), "lpm_registers_small"),
    ("lpm_top", ("rtl/lpm/tcms_lpm_top.sv",), "lpm_random_full_small_2"),
)

# Each block draws from its own units into its own table with its own random
# source, and a drawn line must still elaborate in the block's large build
BLOCKS = {
    "sketch": {
        "units": UNITS,
        "table": TABLE,
        "removed": REMOVED,
        "seed": SEED,
        "prefix": "m",
        "file_list": "rtl/tcms_large.f",
        "top": "tcms_top",
    },
    "salu": {
        "units": SALU_UNITS,
        "table": "dv/salu/mutants.tsv",
        "removed": "dv/salu/mutants_removed.tsv",
        "seed": "dv/salu/mutants_seed.bin",
        "prefix": "s",
        "file_list": "rtl/tcms_salu_large.f",
        "top": "tcms_salu_top",
    },
    "lpm": {
        "units": LPM_UNITS,
        "table": "dv/lpm/mutants.tsv",
        "removed": "dv/lpm/mutants_removed.tsv",
        "seed": "dv/lpm/mutants_seed.bin",
        "prefix": "p",
        "file_list": "rtl/tcms_lpm_large.f",
        "top": "tcms_lpm_top",
    },
}

UNIT_NAMES = tuple(name for name, _, _ in UNITS + SALU_UNITS + LPM_UNITS)


def unit_files(root=".", units=UNITS):
    """Return (unit, file) pairs of every existing unit file, packages left out."""
    pairs = []
    for unit, patterns, _ in units:
        seen = set()
        for pattern in patterns:
            for path in sorted(glob.glob(os.path.join(root, pattern))):
                rel = os.path.relpath(path, root)
                if rel.endswith("_pkg.sv") or rel in seen:
                    continue
                seen.add(rel)
                pairs.append((unit, rel))
    return pairs


def unit_test(unit):
    for name, _, test in UNITS + SALU_UNITS + LPM_UNITS:
        if name == unit:
            return test
    raise KeyError(unit)


def read_rows(path, columns):
    """Read a tab-separated table with '#' comment lines and one header line."""
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path, encoding="utf-8") as handle:
        header = None
        for lineno, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            fields = line.split("\t")
            if header is None:
                if tuple(fields) != columns:
                    raise SystemExit(f"{path}:{lineno}: header is not {' '.join(columns)}")
                header = fields
                continue
            if len(fields) != len(columns):
                raise SystemExit(f"{path}:{lineno}: {len(fields)} fields, expected {len(columns)}")
            rows.append(dict(zip(columns, fields)))
    return rows


def write_rows(path, columns, header_lines, rows):
    for row in rows:
        for key in columns:
            if "\t" in row.get(key, "") or "\n" in row.get(key, ""):
                raise SystemExit(f"{path}: row {row.get('id')} field {key} holds a tab or newline")
    temp = path + ".tmp"
    with open(temp, "w", encoding="utf-8") as handle:
        for line in header_lines:
            handle.write(line + "\n")
        handle.write("\t".join(columns) + "\n")
        for row in rows:
            handle.write("\t".join(row.get(key, "") for key in columns) + "\n")
    os.replace(temp, path)


def read_table(path=TABLE):
    return read_rows(path, COLUMNS)


def write_table(rows, path=TABLE):
    write_rows(path, COLUMNS, TABLE_HEADER, rows)


def read_removed(path=REMOVED):
    return read_rows(path, REMOVED_COLUMNS)


def write_removed(rows, path=REMOVED):
    write_rows(path, REMOVED_COLUMNS, REMOVED_HEADER, rows)
