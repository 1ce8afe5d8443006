#!/usr/bin/env python3
# =============================================================================
# mutant_copy.py : mutated RTL copies for the equivalence miters
# =============================================================================

"""usage: mutant_copy.py OUTPUT_FOLDER"""

import re
import shutil
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "scripts"))
from mutants import read_table  # noqa: E402

SUFFIX = "_mutant"

# Mutant, then the files between the mutated module and the one the miter
# compares, innermost first
MITERS = {
    "pwe-01": ["rtl/pwe/pmc_pwe_coef.sv"],
    "cpm-03": [],
}


def fail(message):
    sys.exit(f"mutant_copy: {message}")


def mutate(row):
    """Return the text of the row's file with its edit made, as mutants.py makes it."""
    path = ROOT / row["file"]
    lines = path.read_text().splitlines(keepends=True) if path.is_file() else []
    number = int(row["line"])
    if not row["file"].startswith("rtl/") or not 0 < number <= len(lines):
        fail(f"{row['id']}: no line {number} in {row['file']}")
    if row["old_text"] == row["new_text"]:
        fail(f"{row['id']}: the edit leaves the line as it is")
    if lines[number - 1].count(row["old_text"]) != 1:
        fail(f"{row['id']}: '{row['old_text']}' is not on {row['file']} line {number} exactly once")
    lines[number - 1] = lines[number - 1].replace(row["old_text"], row["new_text"])
    return "".join(lines)


def main(output):
    rows = {row["id"]: row for row in read_table()}
    for mutant, outer in MITERS.items():
        if mutant not in rows:
            fail(f"{mutant} is not in the mutant table")
        row = rows[mutant]
        folder = output / mutant
        shutil.rmtree(folder, ignore_errors=True)
        folder.mkdir(parents=True)

        # Every module on the path gets the suffix, so that the mutant and the
        # original elaborate side by side in one miter
        sources = [(row["file"], mutate(row))]
        sources += [(file, (ROOT / file).read_text()) for file in outer]
        names = [Path(file).stem for file, _ in sources]
        pattern = re.compile(r"\b(" + "|".join(map(re.escape, names)) + r")\b")

        for index, (file, text) in enumerate(sources):
            name = names[index]
            if not re.search(rf"^\s*module\s+{name}\b", text, re.MULTILINE):
                fail(f"{file} does not declare module {name}")

            # An outer module that no longer instantiates the inner one would
            # compare the original with itself
            if index > 0 and not re.search(rf"^\s*{names[index - 1]}\b", text, re.MULTILINE):
                fail(f"{file} does not instantiate {names[index - 1]}")
            renamed = pattern.sub(lambda match: match.group(1) + SUFFIX, text)
            (folder / f"{name}{SUFFIX}.sv").write_text(renamed)

        print(f"mutant_copy: {mutant} {row['file']}:{row['line']} "
              f"'{row['old_text']}' -> '{row['new_text']}' in {folder.relative_to(ROOT)}")


if __name__ == "__main__":
    if len(sys.argv) != 2:
        sys.exit(__doc__)
    main(Path(sys.argv[1]).resolve())
