#!/usr/bin/env python3
import re
import sys


def read_list_table(lines, title):
    start = lines.index(f".. list-table:: {title}")
    rows = []
    for line in lines[start + 1:]:
        if line.startswith("   * - "):
            rows.append([line[7:].strip()])
        elif line.startswith("     - "):
            rows[-1].append(line[7:].strip())
        elif line.strip() and not line.startswith("   :") and rows:
            break
    header, body = rows[0], rows[1:]
    return [dict(zip(header, row)) for row in body]


def name(cell):
    match = re.fullmatch(r"``(\w+)``", cell)
    if not match:
        sys.exit(f"doc_tables: '{cell}' is not a register or field name")
    return match.group(1)


def main():
    doc, out = sys.argv[1], sys.argv[2]
    lines = open(doc).read().split("\n")
    registers = read_list_table(lines, "Register map")
    fields = read_list_table(lines, "Register fields")

    text = ["/* Register tables read back from the document text. */", ""]
    text.append("static const struct doc_reg doc_regs[] = {")
    for row in registers:
        reg = name(row["Register"])
        text.append(f'    {{"{reg}", "{row["Access"]}", BFEC_{reg}_OFFSET, {row["Offset"]}u, '
                    f'BFEC_{reg}_RESET, {row["Reset"]}u}},')
    text.append("};")
    text.append("")
    text.append("static const struct doc_field doc_fields[] = {")
    for row in fields:
        reg, field = name(row["Register"]), name(row["Field"])
        msb, _, lsb = row["Bits"].partition(":")
        macro = f"BFEC_{reg}_{field}"
        text.append(f'    {{"{reg}", "{field}", {macro}_SHIFT, {macro}_WIDTH, {macro}_MASK, '
                    f'{lsb or msb}u, {msb}u, {row["Reset"]}u}},')
    text.append("};")
    open(out, "w").write("\n".join(text) + "\n")


if __name__ == "__main__":
    main()
